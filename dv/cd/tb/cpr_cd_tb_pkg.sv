// Stimulus types of the compensator's testbench
package cpr_cd_tb_pkg;

  // Kind of cycle in which an access completes, or at which its stimulus line aims
  typedef enum int unsigned {
    CycleAccept,
    CycleStall,
    CycleGap
  } cycle_kind_e;

  localparam int unsigned CycleKinds = 3;

  // One register access of stim.txt. An access between beats runs at its place in the script and has no
  // aim. An access during traffic is placed before beat `placed` of its reset segment.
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

  // Line kinds of a segment played between beats
  typedef enum int unsigned {
    LineBeat,
    LineAccess,
    LineIdle
  } line_kind_e;

  function automatic string kind_name(input cycle_kind_e kind);
    case (kind)
      CycleAccept: return "accept";
      CycleStall: return "stall";
      default: return "gap";
    endcase
  endfunction

  function automatic bit is_hex(string text);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (!((text[i] >= "0" && text[i] <= "9") || (text[i] >= "a" && text[i] <= "f") ||
            (text[i] >= "A" && text[i] <= "F"))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Decimal count without sign or other characters
  function automatic bit is_decimal(string text);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) if (!(text[i] >= "0" && text[i] <= "9")) return 1'b0;
    return 1'b1;
  endfunction

  // Word `index` of a line, counted from 0, or "" past the last
  function automatic string word(string text, int unsigned index);
    int unsigned found;
    int first;
    int last;
    found = 0;
    first = 0;
    while (first < text.len()) begin
      while (first < text.len() && (text[first] == " " || text[first] == "\t")) first++;
      if (first >= text.len()) break;
      last = first;
      while (last + 1 < text.len() && text[last+1] != " " && text[last+1] != "\t") last++;
      if (found == index) return text.substr(first, last);
      found++;
      first = last + 1;
    end
    return "";
  endfunction

endpackage
