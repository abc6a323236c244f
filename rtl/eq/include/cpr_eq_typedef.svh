// Stream type macros of the butterfly equalizer
`ifndef CPR_EQ_TYPEDEF_SVH
`define CPR_EQ_TYPEDEF_SVH

// Input beat, two samples per symbol
`define CPR_EQ_TYPEDEF_IN_BEAT(name, lanes) \
  typedef struct packed { \
    cpr_pkg::cplx8_t [2*(lanes)-1:0] y; \
    cpr_pkg::cplx8_t [2*(lanes)-1:0] x; \
  } name;

// Output beat, one sample per symbol
`define CPR_EQ_TYPEDEF_OUT_BEAT(name, lanes) \
  typedef struct packed { \
    cpr_pkg::cplx8_t [(lanes)-1:0] y; \
    cpr_pkg::cplx8_t [(lanes)-1:0] x; \
  } name;

`endif
