// Two-entry output buffer whose oldest entry always sits in the head register, so the output needs no read
// multiplexer. A push goes to the head when the buffer is empty or its only entry leaves in the same cycle,
// and to the tail otherwise. The full_next_o flag tells the owner that the buffer will hold two entries after
// this cycle, in time to stop the pipeline that feeds it.
module cpr_skid #(
    parameter type entry_t = logic
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   in_valid_i,
    output logic   in_ready_o,
    input  entry_t in_entry_i,
    output logic   out_valid_o,
    input  logic   out_ready_i,
    output entry_t out_entry_o,
    output logic   full_next_o
);

  typedef enum logic [1:0] {
    Empty = 2'd0,
    Half  = 2'd1,
    Full  = 2'd2
  } occupancy_e;

  occupancy_e occupancy_q;
  occupancy_e occupancy_d;
  entry_t head_q;
  entry_t tail_q;
  logic push;
  logic pop;

  assign in_ready_o = (occupancy_q != Full);
  assign out_valid_o = (occupancy_q != Empty);
  assign out_entry_o = head_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Occupancy
  always_comb begin
    occupancy_d = occupancy_q;
    unique case ({
      push, pop
    })
      2'b10:   occupancy_d = (occupancy_q == Empty) ? Half : Full;
      2'b01:   occupancy_d = (occupancy_q == Full) ? Half : Empty;
      default: occupancy_d = occupancy_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= Empty;
    end else begin
      occupancy_q <= occupancy_d;
    end
  end

  assign full_next_o = (occupancy_d == Full);

  // Entries
  always_ff @(posedge clk_i) begin
    if (pop && occupancy_q == Full) begin
      head_q <= tail_q;
    end else if (push && (occupancy_q == Empty || pop)) begin
      head_q <= in_entry_i;
    end

    if (push && occupancy_d == Full) begin
      tail_q <= in_entry_i;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_occupancy_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q inside {Empty, Half, Full});
  a_occupancy_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   occupancy_d == occupancy_e'(occupancy_q + 2'(push) - 2'(pop)));
  logic waiting;
  assign waiting = out_valid_o && !out_ready_i;

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> out_valid_o);
  a_entry_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> $stable(out_entry_o));
  a_full_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_next_o |=> occupancy_q == Full);
`endif

endmodule
