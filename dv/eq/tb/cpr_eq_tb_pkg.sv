// Register access types of the equalizer's testbench
package cpr_eq_tb_pkg;

  // Kind of cycle in which an access completes, or at which its stimulus line aims
  typedef enum int unsigned {
    CycleAccept,
    CycleStall,
    CycleGap
  } cycle_kind_e;

  localparam int unsigned CycleKinds = 3;

  // One register access of stim.txt, placed before beat `placed` of its reset segment. An access
  // between beats runs in the idle cycles ahead of that beat and has no aim.
  typedef struct {
    bit          write;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [31:0] mask;
    bit          error;
    int          line;
    int unsigned placed;
    bit          between;
    cycle_kind_e aim;
  } apb_op_t;

  function automatic string kind_name(input cycle_kind_e kind);
    case (kind)
      CycleAccept: return "accept";
      CycleStall: return "stall";
      default: return "gap";
    endcase
  endfunction

endpackage
