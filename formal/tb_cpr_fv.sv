// Random run of the proof harnesses, so that their properties are also checked by simulation
module tb_cpr_fv;

  import cpr_pkg::*;

  localparam int unsigned StreamLanes = 4;
  localparam int unsigned StreamDepth = 3;
  localparam int unsigned SlipLanes = 12;
  localparam int unsigned SlipSlots = pilot_slots(SlipLanes);
  localparam int unsigned IngressLanes = 48;
  localparam int unsigned Cycles = 200000;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned ResetEvery = 50000;

  logic clk;
  logic rst_n;

  logic in_valid;
  logic [StreamLanes-1:0] frame_start;
  logic out_ready;
  logic in_ready;
  logic out_valid;

  logic advance;
  logic beat_valid;
  pilot_slot_t [SlipSlots-1:0] slot;
  cplx8_t [SlipSlots-1:0] pilot_x;
  cplx8_t [SlipSlots-1:0] pilot_y;
  logic slip;

  logic ingress_advance;
  logic ingress_valid;
  logic [IngressLanes-1:0] ingress_frame_start;
  logic apply_request;
  logic spacing_64;
  pilot_entry_t [PilotTableDepth-1:0] pilot_table;

  int unsigned in_percent;
  int unsigned ready_percent;
  bit wait_for_valid;
  int unsigned accepted = 0;
  int unsigned delivered = 0;
  int unsigned slips = 0;
  int unsigned pilot_beats = 0;

  cpr_stream_order_fv #(
      .Lanes(StreamLanes),
      .Depth(StreamDepth)
  ) u_stream (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_valid_i(in_valid),
      .frame_start_i(frame_start),
      .out_ready_i(out_ready),
      .in_ready_o(in_ready),
      .out_valid_o(out_valid)
  );

  cpr_slip_fv #(
      .Lanes(SlipLanes)
  ) u_slip (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .valid_i(beat_valid),
      .slot_i(slot),
      .pilot_x_i(pilot_x),
      .pilot_y_i(pilot_y),
      .slip_o(slip)
  );

  // The clock starts after reset is asserted, so that every flop sees the edge of rst_n
  cpr_ingress_slots_fv #(
      .Lanes(IngressLanes)
  ) u_ingress (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(ingress_advance),
      .in_valid_i(ingress_valid),
      .frame_start_i(ingress_frame_start),
      .apply_request_i(apply_request),
      .pilot_spacing_64_i(spacing_64),
      .pilot_table_i(pilot_table)
  );

  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Slots in lane order, as the ingress fills them
  function automatic pilot_slot_t [SlipSlots-1:0] draw_slots();
    pilot_slot_t [SlipSlots-1:0] drawn;
    int unsigned lane;
    drawn = '0;
    lane  = $urandom % 4;
    for (int s = 0; s < SlipSlots; s++) begin
      if (lane < SlipLanes && chance(60)) begin
        drawn[s].valid = 1'b1;
        drawn[s].lane = lane_t'(lane);
        drawn[s].value_x = quadrant_t'($urandom);
        drawn[s].value_y = quadrant_t'($urandom);
        lane += 1 + $urandom % 8;
      end else begin
        break;
      end
    end
    return drawn;
  endfunction

  function automatic cplx8_t draw_pilot();
    return
    '{re: sample_t'($urandom_range(0, 254) - 127), im: sample_t'($urandom_range(0, 254) - 127)}
    ;
  endfunction

  // Traffic seen
  always @(posedge clk) begin
    if (rst_n) begin
      accepted    <= accepted + 32'(in_valid && in_ready);
      delivered   <= delivered + 32'(out_valid && out_ready);
      slips       <= slips + 32'(slip);
      pilot_beats <= pilot_beats + 32'(u_ingress.info.pilot_mask != '0);
    end
  end

  // Stimulus, changed on the falling edge
  initial begin
    rst_n = 1'b1;
    in_valid = 1'b0;
    frame_start = '0;
    out_ready = 1'b0;
    advance = 1'b0;
    beat_valid = 1'b0;
    slot = '0;
    pilot_x = '0;
    pilot_y = '0;
    ingress_advance = 1'b0;
    ingress_valid = 1'b0;
    ingress_frame_start = '0;
    apply_request = 1'b0;
    spacing_64 = 1'b0;
    for (int i = 0; i < PilotTableDepth; i++) begin
      pilot_table[i] = pilot_entry_t'($urandom);
    end
    in_percent = 90;
    ready_percent = 90;
    wait_for_valid = 1'b0;
    #1 rst_n = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        in_percent = $urandom_range(10, 100);
        ready_percent = $urandom_range(5, 100);
        wait_for_valid = chance(30);
      end

      // Reset in mid-traffic
      rst_n = !(cycle % ResetEvery == ResetEvery - 1);

      in_valid = chance(in_percent);
      frame_start = chance(5) ? StreamLanes'($urandom) : '0;
      out_ready = chance(ready_percent) && (!wait_for_valid || out_valid);

      advance = chance(80);
      beat_valid = chance(90);
      slot = draw_slots();
      for (int s = 0; s < SlipSlots; s++) begin
        pilot_x[s] = draw_pilot();
        pilot_y[s] = draw_pilot();
      end

      // The top holds the pipeline while in reset, and the registers raise no request while the ingress
      // still owes an estimator switch
      ingress_advance = rst_n && chance(85);
      ingress_valid = chance(90);
      ingress_frame_start = chance(10) ? {$urandom, $urandom} & {$urandom, $urandom} : '0;
      apply_request = chance(5) && !u_ingress.u_ingress.estimator_pending_q;
      spacing_64 = chance(50);

      @(negedge clk);
    end

    $display("accepted %0d, delivered %0d, slip flags %0d, beats with pilots %0d", accepted,
             delivered, slips, pilot_beats);
    if (delivered > Cycles / 10 && slips > 100 && pilot_beats > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: too little traffic to check the properties");
    end
    $finish;
  end

endmodule
