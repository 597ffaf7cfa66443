read_slang -DSYNTHESIS --top tdv_guard_gold tdv_pkg.sv tdv_guard_fetch.sv gold.sv
hierarchy -top tdv_guard_gold
proc; flatten; memory_map; opt_clean
rename tdv_guard_gold gold
design -stash gold_design
read_slang -DSYNTHESIS --top tdv_guard_gate tdv_pkg.sv tdv_guard_fetch.sv gate.sv
hierarchy -top tdv_guard_gate
proc; flatten; memory_map; opt_clean
rename tdv_guard_gate gate
design -stash gate_design
design -copy-from gold_design -as gold gold
design -copy-from gate_design -as gate gate
equiv_make -blacklist m29_blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status
equiv_status -assert
