bench_cpr_cd_ingress.sv
