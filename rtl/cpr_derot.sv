module cpr_derot #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type info_t = cpr_beat_pkg::info_t,
    parameter type out_beat_t = cpr_beat_pkg::out_beat_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    advance_i,
    input  cpr_pkg::settings_t                      settings_i,
    input  info_t                                   info_i,
    input  cpr_pkg::cplx_symbol_t [CFG.lanes-1:0] x_i,
    input  cpr_pkg::cplx_symbol_t [CFG.lanes-1:0] y_i,
    input  cpr_pkg::theta_t       [CFG.lanes-1:0] theta_i,
    input  cpr_pkg::quadrant_t    [CFG.lanes-1:0] quadrant_x_i,
    input  cpr_pkg::quadrant_t    [CFG.lanes-1:0] quadrant_y_i,
    input  logic                                    slip_i,
    input  logic                                    pilot_error_x_i,
    input  logic                                    pilot_error_y_i,
    output logic                                    out_valid_o,
    input  logic                                    out_ready_i,
    output out_beat_t                               out_beat_o,
    output logic                                    stall_request_o,
    output logic                                    apply_done_o
);
endmodule
