[gold]
read_verilog -sv gold.sv
chparam -set DIVIDEND_W 31 -set DIVISOR_W 16 -set QUOTIENT_W 15 tdv_div
prep -top tdv_div

[gate]
read_verilog -sv gate.sv
chparam -set DIVIDEND_W 31 -set DIVISOR_W 16 -set QUOTIENT_W 15 tdv_div
prep -top tdv_div

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
