module cpr_wiener #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type info_t = cpr_beat_pkg::info_t
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      advance_i,
    input  cpr_pkg::settings_t                        settings_i,
    input  cpr_pkg::coef_t          [CFG.lanes-1:0] beta_i,
    input  info_t                                     info_i,
    input  cpr_pkg::cplx_term_t     [CFG.lanes-1:0] term_i,
    output info_t                                     info_o,
    output cpr_pkg::cplx_estimate_t [CFG.lanes-1:0] estimate_o
);
endmodule
