# =============================================================================
# intake_buffers.sby : buffer rotation, order and conservation proof
# =============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS tdv_pkg.sv tdv_intake_buffers.sv tdv_intake_buffers_formal.sv --top tdv_intake_buffers_formal
prep -top tdv_intake_buffers_formal

[files]
../../rtl/common/tdv_pkg.sv
../../rtl/intake/tdv_intake_buffers.sv
tdv_intake_buffers_formal.sv
