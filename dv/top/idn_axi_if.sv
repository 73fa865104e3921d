// idn_axi_if: the AXI4 master port of the block (host clock), seen by the memory model
// and the protocol checker. The master drives req, the memory model drives rsp.
interface idn_axi_if (
    input logic clk,
    input logic rst_n
);
  idn_dv_cfg_pkg::axi_req_t req;
  idn_dv_cfg_pkg::axi_rsp_t rsp;
endinterface
