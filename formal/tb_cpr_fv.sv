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
  localparam int unsigned TopLanes = CPR_CFG_LAYOUT.lanes;
  localparam int unsigned TopLaneWidth = $clog2(TopLanes);
  localparam int unsigned TopCountWidth = 16;
  localparam int unsigned TopEpoch = 4000;
  localparam int unsigned TopWatchLimit = 100;
  localparam int unsigned TopSecondLimit = 40;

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

  logic top_rst_n;
  logic top_in_valid;
  logic [TopLanes-1:0] top_frame_start;
  cplx8_t [TopLanes-1:0] top_x;
  cplx8_t [TopLanes-1:0] top_y;
  logic top_out_ready;
  logic psel;
  logic penable;
  logic [ApbAddrWidth-1:0] paddr;
  logic [TopLaneWidth-1:0] first_lane;
  logic [TopLaneWidth-1:0] second_lane;
  logic [TopCountWidth-1:0] watch;
  logic [TopCountWidth-1:0] second_index;
  logic top_in_ready;
  logic top_out_valid;
  logic [TopLanes-1:0] top_out_frame_start;
  logic pready;
  logic apb_done = 1'b0;

  int unsigned in_percent;
  int unsigned ready_percent;
  bit wait_for_valid;
  int unsigned accepted = 0;
  int unsigned delivered = 0;
  int unsigned slips = 0;
  int unsigned pilot_beats = 0;
  int unsigned top_accepted = 0;
  int unsigned top_delivered = 0;
  int unsigned top_mismatches = 0;
  int unsigned first_delivered = 0;
  int unsigned second_delivered = 0;
  int unsigned top_index = 0;
  logic [TopLanes-1:0] top_expected[$];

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

  cpr_top_order_fv #(
      .CountWidth(TopCountWidth)
  ) u_top_order (
      .clk_i(clk),
      .rst_ni(top_rst_n),
      .in_valid_i(top_in_valid),
      .frame_start_i(top_frame_start),
      .x_i(top_x),
      .y_i(top_y),
      .out_ready_i(top_out_ready),
      .psel_i(psel),
      .penable_i(penable),
      .paddr_i(paddr),
      .first_lane_i(first_lane),
      .second_lane_i(second_lane),
      .pick_first_i(top_index == 32'(watch)),
      .pick_second_i(top_index == 32'(second_index)),
      .watch_i(watch),
      .tag_i(TopLanes'(1) << first_lane),
      .in_ready_o(top_in_ready),
      .out_valid_o(top_out_valid),
      .out_frame_start_o(top_out_frame_start),
      .pready_o(pready)
  );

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

  // The clock starts after reset is asserted, so that every flop sees the edge of rst_n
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

  // Every frame-start vector of the top in order, besides the harness's own checks
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      top_expected.delete();
      top_index <= 0;
    end else begin
      if (top_in_valid && top_in_ready) begin
        top_expected.push_back(top_frame_start);
        top_index <= top_index + 1;
        top_accepted <= top_accepted + 1;
      end
      if (top_out_valid && top_out_ready) begin
        top_delivered <= top_delivered + 1;
        if (top_expected.size() == 0 || top_expected.pop_front() != top_out_frame_start) begin
          top_mismatches <= top_mismatches + 1;
        end
        first_delivered <= first_delivered + 32'(top_out_frame_start == TopLanes'(1) << first_lane);
        second_delivered <= second_delivered + 32'(top_out_frame_start == TopLanes'(1) << second_lane);
      end
    end
  end

  // A new watch after every reset of the top
  task automatic draw_watch();
    watch = TopCountWidth'($urandom % TopWatchLimit);
    second_index = watch + 1 + TopCountWidth'($urandom % TopSecondLimit);
    first_lane = TopLaneWidth'($urandom % TopLanes);
    second_lane = TopLaneWidth'((32'(first_lane) + 1 + $urandom % (TopLanes - 1)) % TopLanes);
  endtask

  // Frame starts that keep both marks to their watched beats
  function automatic logic [TopLanes-1:0] draw_frame_start();
    logic [TopLanes-1:0] marks;
    marks = (TopLanes'(1) << first_lane) | (TopLanes'(1) << second_lane);
    if (top_index == 32'(watch)) begin
      return TopLanes'(1) << first_lane;
    end else if (top_index == 32'(second_index)) begin
      return TopLanes'(1) << second_lane;
    end
    return TopLanes'($urandom) & ~marks;
  endfunction

  // Read-only APB master, which holds an access until PREADY
  always @(posedge clk) begin
    apb_done <= psel && penable && pready;
  end

  always @(negedge clk) begin
    if (apb_done) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end else if (psel && !penable) begin
      penable <= 1'b1;
    end else if (!psel && chance(20)) begin
      psel  <= 1'b1;
      paddr <= ApbAddrWidth'($urandom);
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
    top_rst_n = 1'b1;
    top_in_valid = 1'b0;
    top_frame_start = '0;
    top_x = '0;
    top_y = '0;
    top_out_ready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    draw_watch();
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
    top_rst_n = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    top_rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        in_percent = $urandom_range(10, 100);
        ready_percent = $urandom_range(5, 100);
        wait_for_valid = chance(30);
      end

      // Reset in mid-traffic
      rst_n = !(cycle % ResetEvery == ResetEvery - 1);
      top_rst_n = !(cycle % TopEpoch == TopEpoch - 1);
      if (!top_rst_n) begin
        draw_watch();
      end

      in_valid = chance(in_percent);
      frame_start = chance(5) ? StreamLanes'($urandom) : '0;
      out_ready = chance(ready_percent) && (!wait_for_valid || out_valid);

      top_in_valid = chance(in_percent);
      top_frame_start = draw_frame_start();
      for (int k = 0; k < TopLanes; k++) begin
        top_x[k] = cplx8_t'($urandom);
        top_y[k] = cplx8_t'($urandom);
      end
      top_out_ready = chance(ready_percent) && (!wait_for_valid || top_out_valid);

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
    $display(
        "top: accepted %0d, delivered %0d, out of order %0d, watched beats delivered %0d and %0d",
        top_accepted, top_delivered, top_mismatches, first_delivered, second_delivered);
    if (top_mismatches != 0) begin
      $display("TEST FAILED: the top delivered %0d beats out of order", top_mismatches);
    end else if (delivered > Cycles / 10 && slips > 100 && pilot_beats > 100 &&
                 top_delivered > Cycles / 10 && first_delivered > Cycles / TopEpoch / 2 &&
                 second_delivered > Cycles / TopEpoch / 2) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: too little traffic to check the properties");
    end
    $finish;
  end

endmodule
