// Stream type macro of the dispersion compensator
`ifndef CPR_CD_TYPEDEF_SVH
`define CPR_CD_TYPEDEF_SVH

// Input and output beat, sample 0 the oldest
`define CPR_CD_TYPEDEF_BEAT(name, samples) \
  typedef struct packed { \
    cpr_pkg::cplx8_t [(samples)-1:0] y; \
    cpr_pkg::cplx8_t [(samples)-1:0] x; \
  } name;

`endif
