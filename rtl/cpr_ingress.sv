module cpr_ingress #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type in_beat_t = cpr_beat_pkg::in_beat_t,
    parameter type info_t = cpr_beat_pkg::info_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  advance_i,
    input  logic                                  in_valid_i,
    output logic                                  in_ready_o,
    input  in_beat_t                              in_beat_i,
    input  cpr_pkg::settings_t                    settings_i,
    input  logic                                  apply_request_i,
    output logic                                  apply_tagged_o,
    output logic                                  sync_o,
    output info_t                                 info_o,
    output cpr_pkg::cplx8_t      [CFG.lanes-1:0] x_o,
    output cpr_pkg::cplx8_t      [CFG.lanes-1:0] y_o
);
endmodule
