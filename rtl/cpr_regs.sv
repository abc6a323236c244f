module cpr_regs #(
    parameter cpr_pkg::cpr_cfg_t CFG = cpr_pkg::CPR_CFG_DEFAULT,
    parameter type apb_req_t = cpr_beat_pkg::apb_req_t,
    parameter type apb_resp_t = cpr_beat_pkg::apb_resp_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  apb_req_t                            apb_req_i,
    output apb_resp_t                           apb_resp_o,
    output cpr_pkg::settings_t                  settings_o,
    output cpr_pkg::coef_t     [CFG.lanes-1:0] beta_o,
    output logic                                apply_request_o,
    input  logic                                apply_tagged_i,
    input  logic                                apply_done_i,
    input  logic                                sync_i
);
endmodule
