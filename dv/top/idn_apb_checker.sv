// idn_apb_checker: concurrent APB4 protocol checks of the register port, bound to
// idn_apb_if: setup is followed by access, the request is stable through the access until
// pready, pready and pslverr are known during an access, pslverr only with pready.
module idn_apb_checker (
    input logic                     clk_i,
    input logic                     rst_ni,
    input idn_dv_cfg_pkg::apb_req_t req_i,
    input idn_dv_cfg_pkg::apb_rsp_t rsp_i
);
  logic access;

  assign access = req_i.psel && req_i.penable;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); setup_is_followed_by_access :
  assert property (req_i.psel && !req_i.penable |=> req_i.psel && req_i.penable);
  request_stable_until_ready :
  assert property (access && !rsp_i.pready |=> access && $stable(
      req_i.paddr
  ) && $stable(
      req_i.pwrite
  ) && $stable(
      req_i.pwdata
  ));
  pready_is_known_in_access :
  assert property (access |-> !$isunknown(rsp_i.pready));
  prdata_is_known_on_read :
  assert property (access && rsp_i.pready && !req_i.pwrite |-> !$isunknown(rsp_i.prdata));
  pslverr_only_with_pready :
  assert property (access && rsp_i.pslverr |-> rsp_i.pready);

endmodule
