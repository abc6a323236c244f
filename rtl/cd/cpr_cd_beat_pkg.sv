// Stream and APB4 types of the dispersion compensator's full and layout builds
`include "cpr_typedef.svh"
`include "cpr_cd_typedef.svh"

package cpr_cd_beat_pkg;

  // Full build
  `CPR_CD_TYPEDEF_BEAT(beat_t, 96)

  // Layout build
  `CPR_CD_TYPEDEF_BEAT(beat_layout_t, 24)

  // Register port
  `CPR_TYPEDEF_APB_REQ(apb_req_t, cpr_cd_pkg::ApbAddrWidth)
  `CPR_TYPEDEF_APB_RESP(apb_resp_t)

endpackage
