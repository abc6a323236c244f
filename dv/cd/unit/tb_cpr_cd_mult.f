bench_cpr_cd_mult.sv
