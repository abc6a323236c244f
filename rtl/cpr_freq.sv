module cpr_freq #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type info_t = cpr_beat_pkg::info_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    advance_i,
    input  cpr_pkg::settings_t                      settings_i,
    input  info_t                                   info_i,
    input  cpr_pkg::cplx8_t       [CFG.lanes-1:0] x_i,
    input  cpr_pkg::cplx8_t       [CFG.lanes-1:0] y_i,
    output info_t                                   info_o,
    output cpr_pkg::cplx_symbol_t [CFG.lanes-1:0] x_o,
    output cpr_pkg::cplx_symbol_t [CFG.lanes-1:0] y_o
);
endmodule
