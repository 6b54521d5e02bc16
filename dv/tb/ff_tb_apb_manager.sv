module ff_tb_apb_manager #(
    parameter type apb_req_t = ff_pkg::ff_apb_req_t,
    parameter type apb_rsp_t = ff_pkg::ff_apb_rsp_t
) (
    input  logic     clk_i,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);
  import ff_tb_pkg::*;

  localparam int unsigned ResultSlots = 256;

  // callers queue requests for the one bus process
  typedef struct packed {
    logic aligned;
    logic write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } request_t;

  logic [$bits(request_t)-1:0] requests[$];
  event request_posted;
  int unsigned issued = 0;
  int unsigned completed = 0;
  logic [31:0] result_data[ResultSlots];
  bit result_error[ResultSlots];
  int unsigned max_wait = 1;
  longint unsigned transfers = 0;

  initial req_o = '0;

  // aligned requests start in the calling cycle, others at the next clock edge
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                          input bit aligned = 0);
    request_t request;
    int unsigned id;
    request.aligned = aligned;
    request.write = write;
    request.addr = addr;
    request.data = wdata;
    request.strb = strb;
    id = issued;
    issued++;
    requests.push_back(request);
    ->request_posted;
    while (completed <= id) @(posedge clk_i);
    rdata  = result_data[id%ResultSlots];
    slverr = result_error[id%ResultSlots];
  endtask

  always begin
    request_t request;
    int unsigned waits;
    if (requests.size() == 0) @(request_posted);
    request = requests.pop_front();
    if (!request.aligned) @(posedge clk_i);
    req_o.paddr <= request.addr;
    req_o.pprot <= 3'b000;
    req_o.psel <= 1'b1;
    req_o.penable <= 1'b0;
    req_o.pwrite <= request.write;
    req_o.pwdata <= request.write ? request.data : 32'h5a5a_a5a5;
    req_o.pstrb <= request.write ? request.strb : 4'h0;
    @(posedge clk_i);
    req_o.penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk_i);
      if (rsp_i.pready) break;
      waits++;
    end
    req_o.psel <= 1'b0;
    req_o.penable <= 1'b0;
    result_data[completed%ResultSlots]  = rsp_i.prdata;
    result_error[completed%ResultSlots] = rsp_i.pslverr;
    transfers++;
    if (waits > max_wait)
      tb_error($sformatf(
               "APB %s of 0x%03h took %0d wait states",
               request.write ? "write" : "read",
               request.addr,
               waits
               ));
    if (!request.write && rsp_i.pslverr && rsp_i.prdata != 32'h0)
      tb_error($sformatf(
               "APB read of 0x%03h with PSLVERR returned 0x%08h", request.addr, rsp_i.prdata));
    completed++;
  end

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input bit expect_error = 0);
    logic [31:0] unused;
    bit slverr;
    transfer(1, addr, data, 4'hf, unused, slverr);
    if (slverr != expect_error)
      tb_error($sformatf(
               "APB write of 0x%08h to 0x%03h: PSLVERR %0d, expected %0d",
               data,
               addr,
               slverr,
               expect_error
               ));
  endtask

  task automatic write_strobe(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit expect_error);
    logic [31:0] unused;
    bit slverr;
    transfer(1, addr, data, strb, unused, slverr);
    if (slverr != expect_error)
      tb_error($sformatf(
               "APB write to 0x%03h with strobe %b: PSLVERR %0d, expected %0d",
               addr,
               strb,
               slverr,
               expect_error
               ));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data,
                      input bit expect_error = 0);
    bit slverr;
    transfer(0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr != expect_error)
      tb_error($sformatf("APB read of 0x%03h: PSLVERR %0d, expected %0d", addr, slverr, expect_error
               ));
  endtask

  task automatic check(input logic [11:0] addr, input logic [31:0] expected,
                       input logic [31:0] mask, input string what);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf(
               "%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
               what,
               addr,
               data,
               expected,
               mask
               ));
  endtask

endmodule
