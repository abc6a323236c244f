// Stream and APB4 types of the equalizer's full and layout builds
`include "cpr_typedef.svh"
`include "cpr_eq_typedef.svh"

package cpr_eq_beat_pkg;

  // Full build
  `CPR_EQ_TYPEDEF_IN_BEAT(in_beat_t, 48)
  `CPR_EQ_TYPEDEF_OUT_BEAT(out_beat_t, 48)

  // Layout build
  `CPR_EQ_TYPEDEF_IN_BEAT(in_beat_layout_t, 12)
  `CPR_EQ_TYPEDEF_OUT_BEAT(out_beat_layout_t, 12)

  // Register port
  `CPR_TYPEDEF_APB_REQ(apb_req_t, cpr_eq_pkg::ApbAddrWidth)
  `CPR_TYPEDEF_APB_RESP(apb_resp_t)

endpackage
