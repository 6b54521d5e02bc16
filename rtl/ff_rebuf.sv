module ff_rebuf #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type rebuf_req_t = ff_pkg::ff_rebuf_req_t,
    localparam int unsigned Lanes = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         wr_valid_i,
    input  rebuf_req_t                   wr_i,
    input  logic                         sss_valid_i,
    input  rebuf_req_t                   sss_req_i,
    output ff_pkg::ff_iq16_t [Lanes-1:0] sss_rdata_o,
    input  logic                         dmrs_valid_i,
    input  rebuf_req_t                   dmrs_req_i,
    output ff_pkg::ff_iq16_t [Lanes-1:0] dmrs_rdata_o
);

  localparam int unsigned NumBufs = ff_pkg::NumReBufs;
  localparam int unsigned Depth = ff_pkg::ReWordsPerBuf;
  localparam int unsigned AddrW = ff_pkg::ReWordW;
  localparam int unsigned Width = Lanes * 2 * ff_pkg::InSampleW;

  typedef logic [Width-1:0] word_t;

  word_t rdata[NumBufs];

  // one port per buffer and cycle, so the request mux needs no arbitration
  for (genvar b = 0; b < NumBufs; b++) begin : g_buffer
    logic wr_hit;
    logic sss_hit;
    logic dmrs_hit;
    logic req;
    logic [AddrW-1:0] addr;

    assign wr_hit   = wr_valid_i && wr_i.buffer == ff_pkg::ff_rebuf_t'(b);
    assign sss_hit  = sss_valid_i && sss_req_i.buffer == ff_pkg::ff_rebuf_t'(b);
    assign dmrs_hit = dmrs_valid_i && dmrs_req_i.buffer == ff_pkg::ff_rebuf_t'(b);
    assign req      = wr_hit || sss_hit || dmrs_hit;
    assign addr     = wr_hit ? wr_i.addr : (sss_hit ? sss_req_i.addr : dmrs_req_i.addr);

    ff_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (wr_hit),
        .addr_i (addr),
        .wdata_i(wr_i.data),
        .rdata_o(rdata[b])
    );
  end

  // read data register, two cycles after the request
  ff_pkg::ff_rebuf_t sss_buffer_q;
  ff_pkg::ff_rebuf_t dmrs_buffer_q;
  word_t sss_rdata_q;
  word_t dmrs_rdata_q;

  always_ff @(posedge clk_i) begin
    if (sss_valid_i) begin
      sss_buffer_q <= sss_req_i.buffer;
    end
    if (dmrs_valid_i) begin
      dmrs_buffer_q <= dmrs_req_i.buffer;
    end
    sss_rdata_q  <= rdata[sss_buffer_q];
    dmrs_rdata_q <= rdata[dmrs_buffer_q];
  end

  assign sss_rdata_o  = sss_rdata_q;
  assign dmrs_rdata_o = dmrs_rdata_q;

  // unused
  logic unused;
  assign unused = ^{Cfg, sss_req_i.data, dmrs_req_i.data};

  // assertions
  a_one_port_per_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(wr_valid_i && sss_valid_i && wr_i.buffer == sss_req_i.buffer)
      && !(wr_valid_i && dmrs_valid_i && wr_i.buffer == dmrs_req_i.buffer)
      && !(sss_valid_i && dmrs_valid_i && sss_req_i.buffer == dmrs_req_i.buffer))
  else $error("two ports address one RE buffer in the same cycle");

  a_port_direction :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(wr_valid_i && !wr_i.write) && !(sss_valid_i && sss_req_i.write)
      && !(dmrs_valid_i && dmrs_req_i.write))
  else $error("write bit does not match the port");

  a_buffer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(wr_valid_i && wr_i.buffer >= ff_pkg::ff_rebuf_t'(NumBufs))
      && !(sss_valid_i && sss_req_i.buffer >= ff_pkg::ff_rebuf_t'(NumBufs))
      && !(dmrs_valid_i && dmrs_req_i.buffer >= ff_pkg::ff_rebuf_t'(NumBufs)))
  else $error("RE buffer index out of range");

endmodule
