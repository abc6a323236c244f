bench_cpr_cd_output.sv
