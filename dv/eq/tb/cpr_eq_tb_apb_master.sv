// APB4 master of the equalizer's testbench, stepped a cycle at a time by the stream source
module cpr_eq_tb_apb_master #(
    parameter type apb_req_t  = logic,
    parameter type apb_resp_t = logic
) (
    input  logic      clk_i,
    output apb_req_t  apb_req_o,
    input  apb_resp_t apb_resp_i
);

  import cpr_eq_tb_pkg::*;

  localparam int unsigned AddrWidth = $bits(apb_req_o.paddr);

  initial apb_req_o = '0;

  function automatic bit fits(input logic [31:0] addr);
    return (addr >> AddrWidth) == 0;
  endfunction

  function automatic apb_req_t setup_request(input apb_op_t op);
    apb_req_t request;
    request = '0;
    request.paddr = op.addr[AddrWidth-1:0];
    request.psel = 1'b1;
    request.pwrite = op.write;
    request.pwdata = op.write ? op.data : '0;
    request.pstrb = op.write ? op.strb : '0;
    return request;
  endfunction

  // Stepped use. The source calls these between the edges. Each drives the request for the rest of the
  // cycle, and the slave samples it at the next rising edge.
  function automatic void drive_setup(input apb_op_t op);
    apb_req_o = setup_request(op);
  endfunction

  function automatic void drive_access();
    apb_req_o.penable = 1'b1;
  endfunction

  function automatic void drive_idle();
    apb_req_o = '0;
  endfunction

  // Called at a rising edge, so the request changes after the slave has sampled it
  task automatic idle_after_edge();
    apb_req_o <= '0;
  endtask

  // Response sampled at the edge that ends the access phase, empty when it is the expected one
  function automatic string check_response(input apb_op_t op);
    if (apb_resp_i.pslverr !== op.error) begin
      return $sformatf(
          "APB %s %h: PSLVERR %b, expected %b",
          op.write ? "write" : "read",
          op.addr,
          apb_resp_i.pslverr,
          op.error
      );
    end
    if (!op.write && ((apb_resp_i.prdata & op.mask) !== (op.data & op.mask))) begin
      return $sformatf(
          "APB read %h: PRDATA %h, expected %h under mask %h",
          op.addr,
          apb_resp_i.prdata,
          op.data,
          op.mask
      );
    end
    return "";
  endfunction

  // Called at the rising edge that sampled the setup phase
  task automatic enter_access(input apb_op_t op);
    apb_req_t request;
    request = setup_request(op);
    request.penable = 1'b1;
    apb_req_o <= request;
  endtask

  // Rest of an access phase, from a rising edge on. A negative expected_waits leaves the wait states
  // unchecked.
  task automatic complete(input apb_op_t op, input int expected_waits, output string message);
    int waits;

    waits = 0;
    forever begin
      @(posedge clk_i);
      if (apb_resp_i.pready === 1'b1) break;
      waits++;
    end
    message = check_response(op);
    apb_req_o <= '0;

    if (message == "" && expected_waits >= 0 && waits != expected_waits) begin
      message = $sformatf(
          "APB %s %h: %0d wait states, expected %0d",
          op.write ? "write" : "read",
          op.addr,
          waits,
          expected_waits
      );
    end
  endtask

  // Whole access from the current rising edge, used for the access that waits out the reset
  // synchronizer
  task automatic access (input apb_op_t op, input int expected_waits, output string message);
    apb_req_o <= setup_request(op);
    @(posedge clk_i);
    enter_access(op);
    complete(op, expected_waits, message);
  endtask

endmodule
