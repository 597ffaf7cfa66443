dv/tb/tdv_tb_pkg.sv
dv/tb/tdv_tb_stream_source.sv
dv/tb/tdv_tb_dac_sink.sv
dv/tb/tdv_tb_apb_master.sv
dv/tb/tdv_tb_amplifier.sv
dv/tb/tdv_tb_obs_receiver.sv
dv/tb/tdv_tb_adapt_monitor.sv
dv/tb/tdv_tb_top.sv
