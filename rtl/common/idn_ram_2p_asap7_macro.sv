// idn_ram_2p_asap7_macro: one ASAP7 register-file macro (one read, one write port),
// chosen by MACRO (idn_ram_asap7_pkg::rf_macro_e), behind one port list for the tiling in
// idn_ram_2p_asap7. The write port is clocked by wr_clk_i and the read port by rd_clk_i;
// the write mask is all ones.
// Latency: rdata_out one cycle after a read.
module idn_ram_2p_asap7_macro #(
    parameter  int unsigned MACRO     = 0,
    localparam int unsigned M_DEPTH   = idn_ram_asap7_pkg::rf_info(MACRO).depth,
    localparam int unsigned M_WIDTH   = idn_ram_asap7_pkg::rf_info(MACRO).width,
    localparam int unsigned ADDR_BITS = $clog2(M_DEPTH)
) (
    // Write port
    input  logic                 wr_clk_i,
    input  logic                 wr_en_i,
    input  logic [ADDR_BITS-1:0] wr_addr_i,
    input  logic [  M_WIDTH-1:0] wr_data_i,
    // Read port
    input  logic                 rd_clk_i,
    input  logic                 rd_en_i,
    input  logic [ADDR_BITS-1:0] rd_addr_i,
    output logic [  M_WIDTH-1:0] rd_data_o
);

  import idn_ram_asap7_pkg::*;

  logic [M_WIDTH-1:0] wmask;

  assign wmask = '1;

  `define IDN_RF_MACRO(NAME) \
    NAME u_macro ( \
      .rclk      (rd_clk_i), \
      .ren_in    (rd_en_i), \
      .raddr_in  (rd_addr_i), \
      .rdata_out (rd_data_o), \
      .wclk      (wr_clk_i), \
      .wen_in    (wr_en_i), \
      .waddr_in  (wr_addr_i), \
      .wdata_in  (wr_data_i), \
      .wmask_in  (wmask) \
    );

  if (MACRO == RF_FAKEREGFILE_32X46) begin : gen_fakeregfile_32x46
    `IDN_RF_MACRO(fakeregfile_32x46)
  end else if (MACRO == RF_FAKEREGFILE_64X64) begin : gen_fakeregfile_64x64
    `IDN_RF_MACRO(fakeregfile_64x64)
  end else if (MACRO == RF_FAKEREGFILE_128X64) begin : gen_fakeregfile_128x64
    `IDN_RF_MACRO(fakeregfile_128x64)
  end else begin : gen_macro_check
    $error("idn_ram_2p_asap7_macro: unknown MACRO");
  end

  `undef IDN_RF_MACRO

endmodule
