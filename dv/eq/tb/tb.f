../../tb/cpr_tb_pkg.sv
cpr_eq_tb_pkg.sv
cpr_eq_tb_apb_master.sv
cpr_eq_tb_stream_source.sv
cpr_eq_tb_sink.sv
cpr_eq_tb_scoreboard.sv
cpr_eq_tb_cover.sv
tb_cpr_eq_top.sv
