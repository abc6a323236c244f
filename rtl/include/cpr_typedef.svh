// Stream, sideband and APB4 type macros
`ifndef CPR_TYPEDEF_SVH
`define CPR_TYPEDEF_SVH

// Input beat from the equalizer
`define CPR_TYPEDEF_IN_BEAT(name, lanes) \
  typedef struct packed { \
    logic [(lanes)-1:0] frame_start; \
    cpr_pkg::cplx8_t [(lanes)-1:0] y; \
    cpr_pkg::cplx8_t [(lanes)-1:0] x; \
  } name;

// Output beat to the demapper
`define CPR_TYPEDEF_OUT_BEAT(name, lanes) \
  typedef struct packed { \
    logic slip; \
    logic pilot_error_y; \
    logic pilot_error_x; \
    logic [(lanes)-1:0] pilot_mask; \
    logic [(lanes)-1:0] frame_start; \
    cpr_pkg::hard_t [(lanes)-1:0] hard_y; \
    cpr_pkg::hard_t [(lanes)-1:0] hard_x; \
    cpr_pkg::cplx8_t [(lanes)-1:0] soft_y; \
    cpr_pkg::cplx8_t [(lanes)-1:0] soft_x; \
  } name;

// Beat sideband carried down the pipeline
`define CPR_TYPEDEF_INFO(name, lanes) \
  typedef struct packed { \
    logic valid; \
    logic near_tag; \
    logic sync; \
    logic sym_switch; \
    cpr_pkg::lane_t sym_switch_lane; \
    logic est_switch; \
    logic restart; \
    logic [(lanes)-1:0] frame_start; \
    logic [(lanes)-1:0] pilot_mask; \
    cpr_pkg::pilot_slot_t [cpr_pkg::pilot_slots(lanes)-1:0] slot; \
  } name;

// APB4 request and response
`define CPR_TYPEDEF_APB_REQ(name, addr_width) \
  typedef struct packed { \
    logic [(addr_width)-1:0] paddr; \
    logic [2:0] pprot; \
    logic psel; \
    logic penable; \
    logic pwrite; \
    logic [31:0] pwdata; \
    logic [3:0] pstrb; \
  } name;

`define CPR_TYPEDEF_APB_RESP(name) \
  typedef struct packed { \
    logic pready; \
    logic [31:0] prdata; \
    logic pslverr; \
  } name;

`endif
