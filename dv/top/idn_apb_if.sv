// idn_apb_if: the APB4 register port of the block (host clock). The APB driver drives
// req; the block drives rsp.
interface idn_apb_if (
    input logic clk,
    input logic rst_n
);
  idn_dv_cfg_pkg::apb_req_t req;
  idn_dv_cfg_pkg::apb_rsp_t rsp;
endinterface
