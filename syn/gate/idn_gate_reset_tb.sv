// idn_gate_reset_tb: reset check of the synthesized boot netlist (idn_top_boot) in Icarus,
// with the platform's cell models (verilog/stdcell *RVT*.v, empty.v) and the macro models
// of rtl/common/tech/asap7. Every flop and macro starts unknown (X). Both resets are low
// from time 0 with both clocks running (core 400 MHz, host 500 MHz) and every input at a
// known idle value; both are released together after RESET_CYCLES core cycles. From
// CHECK_FROM core cycles after the release to CHECK_CYCLES, every control output (AXI
// valid and ready, APB ready and error, interrupts, PHY strobes, chip enables, enables)
// must be 0 or 1 at every core clock edge. Data outputs (addresses, write data, read data,
// DQ) may stay unknown: datapath registers have no reset. Prints one line per unknown
// output (at most 20) and "GATE RESET PASSED" or "GATE RESET FAILED".
`timescale 1ps / 1ps
module idn_gate_reset_tb;

  // Boot configuration (idn_cfg_pkg::CFG_BOOT): the port widths of the netlist.
  localparam int ID_BITS = 6;
  localparam int ADDR_BITS = 48;
  localparam int DATA_BITS = 64;
  localparam int REG_ADDR_BITS = 12;
  localparam int CHANNELS = 2;
  localparam int DIES = CHANNELS * 2;
  localparam int BEATS = CHANNELS * 4;
  localparam int CORE_HALF_PS = 1250;
  localparam int HOST_HALF_PS = 1000;
  localparam int RESET_CYCLES = 20;
  // The reset synchronizers release a few cycles after the inputs; control state is
  // expected known from then on.
  localparam int CHECK_FROM = 8;
  localparam int CHECK_CYCLES = 400;
  localparam int MAX_REPORTS = 20;

  logic clk = 1'b0;
  logic hclk = 1'b0;
  logic rst_n = 1'b0;
  logic hrst_n = 1'b0;

  always #(CORE_HALF_PS) clk = ~clk;
  always #(HOST_HALF_PS) hclk = ~hclk;

  // AXI4 master
  wire [    ID_BITS-1:0] awid;
  wire [  ADDR_BITS-1:0] awaddr;
  wire [            7:0] awlen;
  wire [            2:0] awsize;
  wire [            1:0] awburst;
  wire [            3:0] awcache;
  wire [            2:0] awprot;
  wire                   awvalid;
  wire [  DATA_BITS-1:0] wdata;
  wire [DATA_BITS/8-1:0] wstrb;
  wire                   wlast;
  wire                   wvalid;
  wire                   bready;
  wire [    ID_BITS-1:0] arid;
  wire [  ADDR_BITS-1:0] araddr;
  wire [            7:0] arlen;
  wire [            2:0] arsize;
  wire [            1:0] arburst;
  wire [            3:0] arcache;
  wire [            2:0] arprot;
  wire                   arvalid;
  wire                   rready;
  // APB4 slave and interrupts
  wire [           31:0] prdata;
  wire                   pready;
  wire                   pslverr;
  wire                   irq_cpl;
  wire                   irq_err;
  // PHY
  wire [   CHANNELS-1:0] tx_valid;
  wire [       DIES-1:0] ce_n;
  wire [   CHANNELS-1:0] cle;
  wire [   CHANNELS-1:0] ale;
  wire [      BEATS-1:0] we;
  wire [      BEATS-1:0] re;
  wire [    BEATS*8-1:0] dq;
  wire [   CHANNELS-1:0] dq_oe;
  wire [   CHANNELS-1:0] dqs_gate;

  idn_top_boot u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hclk_i         (hclk),
      .hrst_ni        (hrst_n),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (1'b0),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (1'b0),
      .m_axi_bid      ({ID_BITS{1'b0}}),
      .m_axi_bresp    (2'b00),
      .m_axi_bvalid   (1'b0),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (1'b0),
      .m_axi_rid      ({ID_BITS{1'b0}}),
      .m_axi_rdata    ({DATA_BITS{1'b0}}),
      .m_axi_rresp    (2'b00),
      .m_axi_rlast    (1'b0),
      .m_axi_rvalid   (1'b0),
      .m_axi_rready   (rready),
      .s_apb_paddr    ({REG_ADDR_BITS{1'b0}}),
      .s_apb_pprot    (3'b000),
      .s_apb_psel     (1'b0),
      .s_apb_penable  (1'b0),
      .s_apb_pwrite   (1'b0),
      .s_apb_pwdata   (32'h0),
      .s_apb_pstrb    (4'h0),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .irq_cpl_o      (irq_cpl),
      .irq_err_o      (irq_err),
      .phy_tx_valid_o (tx_valid),
      .phy_tx_credit_i({CHANNELS{1'b0}}),
      .phy_ce_n_o     (ce_n),
      .phy_cle_o      (cle),
      .phy_ale_o      (ale),
      .phy_we_o       (we),
      .phy_re_o       (re),
      .phy_dq_o       (dq),
      .phy_dq_oe_o    (dq_oe),
      .phy_dqs_gate_o (dqs_gate),
      .phy_rx_valid_i ({BEATS{1'b0}}),
      .phy_rx_dq_i    ({BEATS * 8{1'b0}}),
      .phy_rb_n_i     ({DIES{1'b1}})
  );

  // Control outputs, one name per bit group.
  localparam int NUM_CONTROL = 17;
  wire [NUM_CONTROL-1:0] unknown;
  assign unknown = {
    ^awvalid === 1'bx,
    ^wvalid === 1'bx,
    ^bready === 1'bx,
    ^arvalid === 1'bx,
    ^rready === 1'bx,
    ^pready === 1'bx,
    ^pslverr === 1'bx,
    ^irq_cpl === 1'bx,
    ^irq_err === 1'bx,
    ^tx_valid === 1'bx,
    ^ce_n === 1'bx,
    ^cle === 1'bx,
    ^ale === 1'bx,
    ^we === 1'bx,
    ^re === 1'bx,
    ^dq_oe === 1'bx,
    ^dqs_gate === 1'bx
  };

  function automatic string control_name(input int i);
    case (i)
      16: return "m_axi_awvalid";
      15: return "m_axi_wvalid";
      14: return "m_axi_bready";
      13: return "m_axi_arvalid";
      12: return "m_axi_rready";
      11: return "s_apb_pready";
      10: return "s_apb_pslverr";
      9: return "irq_cpl_o";
      8: return "irq_err_o";
      7: return "phy_tx_valid_o";
      6: return "phy_ce_n_o";
      5: return "phy_cle_o";
      4: return "phy_ale_o";
      3: return "phy_we_o";
      2: return "phy_re_o";
      1: return "phy_dq_oe_o";
      default: return "phy_dqs_gate_o";
    endcase
  endfunction

  integer cycle = 0;
  integer reports = 0;
  integer checked = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #(CORE_HALF_PS / 2);
    rst_n  = 1'b1;
    hrst_n = 1'b1;
    $display("gate reset: resets released at %0t ps", $time);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle = cycle + 1;
      if (cycle >= CHECK_FROM) begin
        checked = checked + 1;
        for (int i = 0; i < NUM_CONTROL; i++) begin
          if (unknown[i] && reports < MAX_REPORTS) begin
            $display("gate reset: %s unknown at core cycle %0d after release", control_name(i),
                     cycle);
            reports = reports + 1;
          end
        end
      end
      if (cycle == CHECK_CYCLES) begin
        if (reports == 0 && checked > 0) begin
          $display("gate reset: %0d control outputs known at %0d core edges", NUM_CONTROL, checked);
          $display("GATE RESET PASSED");
        end else begin
          $display("GATE RESET FAILED");
        end
        $finish;
      end
    end
  end

endmodule
