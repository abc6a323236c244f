// APB4 master with write and read tasks
module cpr_tb_apb_master #(
    parameter type apb_req_t  = logic,
    parameter type apb_resp_t = logic
) (
    input  logic      clk_i,
    output apb_req_t  apb_req_o,
    input  apb_resp_t apb_resp_i
);

  localparam int unsigned AddrWidth = $bits(apb_req_o.paddr);

  initial apb_req_o = '0;

  // One access, started at the current clock edge with its setup phase. Returns after the edge that
  // ends the access phase, so a following access goes straight to its setup phase. A negative
  // expected_waits leaves the wait states unchecked.
  task automatic access (input bit write, input logic [31:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, input logic [31:0] mask, input bit error,
                         input int expected_waits, output bit ok, output string message);
    apb_req_t request;
    int waits;
    logic [31:0] rdata;
    logic slverr;

    ok = 1'b1;
    message = "";
    if ((addr >> AddrWidth) != 0) begin
      ok = 1'b0;
      message = $sformatf("APB address %h is wider than PADDR", addr);
      return;
    end

    // Setup phase
    request = '0;
    request.paddr = addr[AddrWidth-1:0];
    request.psel = 1'b1;
    request.pwrite = write;
    request.pwdata = write ? data : '0;
    request.pstrb = write ? strb : '0;
    apb_req_o <= request;
    @(posedge clk_i);

    // Access phase
    request.penable = 1'b1;
    apb_req_o <= request;
    waits = 0;
    forever begin
      @(posedge clk_i);
      if (apb_resp_i.pready === 1'b1) break;
      waits++;
    end
    rdata  = apb_resp_i.prdata;
    slverr = apb_resp_i.pslverr;
    apb_req_o <= '0;

    // Response checks
    if (slverr !== error) begin
      ok = 1'b0;
      message = $sformatf("APB %s %h: PSLVERR %b, expected %b", write ? "write" : "read", addr,
                          slverr, error);
    end else if (!write && ((rdata & mask) !== (data & mask))) begin
      ok = 1'b0;
      message =
          $sformatf("APB read %h: PRDATA %h, expected %h under mask %h", addr, rdata, data, mask);
    end else if (expected_waits >= 0 && waits != expected_waits) begin
      ok = 1'b0;
      message = $sformatf(
          "APB %s %h: %0d wait states, expected %0d",
          write ? "write" : "read",
          addr,
          waits,
          expected_waits
      );
    end
  endtask

  task automatic write(input logic [31:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       input bit error, input int expected_waits, output bit ok,
                       output string message);
    access (1'b1, addr, data, strb, '0, error, expected_waits, ok, message);
  endtask

  task automatic read(input logic [31:0] addr, input logic [31:0] data, input logic [31:0] mask,
                      input bit error, input int expected_waits, output bit ok,
                      output string message);
    access (1'b0, addr, data, '0, mask, error, expected_waits, ok, message);
  endtask

endmodule
