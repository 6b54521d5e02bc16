module ff_cell_search #(
    parameter ff_pkg::ff_cfg_t Cfg = ff_pkg::FfCfgBuild,
    parameter type axis_req_t = ff_pkg::ff_axis_req_t,
    parameter type axis_rsp_t = ff_pkg::ff_axis_rsp_t,
    parameter type apb_req_t = ff_pkg::ff_apb_req_t,
    parameter type apb_rsp_t = ff_pkg::ff_apb_rsp_t,
    parameter type axi_req_t = ff_pkg::ff_axi_req_t,
    parameter type axi_rsp_t = ff_pkg::ff_axi_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      test_mode_i,
    input  axis_req_t s_axis_req_i,
    output axis_rsp_t s_axis_rsp_o,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output axi_req_t  m_axi_req_o,
    input  axi_rsp_t  m_axi_rsp_i,
    output logic      irq_o
);

endmodule
