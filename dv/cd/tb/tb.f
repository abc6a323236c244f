../../tb/cpr_tb_pkg.sv
cpr_cd_tb_pkg.sv
cpr_cd_tb_apb_master.sv
cpr_cd_tb_stream_source.sv
cpr_cd_tb_sink.sv
cpr_cd_tb_scoreboard.sv
cpr_cd_tb_port_rules.sv
cpr_cd_tb_cover.sv
tb_cpr_cd_top.sv
