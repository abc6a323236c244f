cpr_cd_tb_fft_harness.sv
