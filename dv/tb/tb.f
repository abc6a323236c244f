cpr_tb_pkg.sv
cpr_tb_apb_master.sv
cpr_tb_stream_source.sv
cpr_tb_demapper_sink.sv
cpr_tb_scoreboard.sv
cpr_tb_cover.sv
tb_cpr_top.sv
