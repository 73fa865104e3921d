// idn_ram_1p_asap7_macro: one single-port ASAP7 platform macro, chosen by MACRO
// (idn_ram_asap7_pkg::sp_macro_e), behind one port list for the tiling in
// idn_ram_1p_asap7. Pins: clk, ce_in, we_in (active high), addr_in, wd_in, rd_out.
// Latency: rd_out one cycle after a read; the macro has no write mask.
module idn_ram_1p_asap7_macro #(
    parameter  int unsigned MACRO     = 0,
    localparam int unsigned M_DEPTH   = idn_ram_asap7_pkg::sp_info(MACRO).depth,
    localparam int unsigned M_WIDTH   = idn_ram_asap7_pkg::sp_info(MACRO).width,
    localparam int unsigned ADDR_BITS = $clog2(M_DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] addr_i,
    input  logic [  M_WIDTH-1:0] wdata_i,
    output logic [  M_WIDTH-1:0] rdata_o
);

  import idn_ram_asap7_pkg::*;

  `define IDN_SP_MACRO(NAME) \
    NAME u_macro ( \
      .clk     (clk_i), \
      .ce_in   (ce_i), \
      .we_in   (we_i), \
      .addr_in (addr_i), \
      .wd_in   (wdata_i), \
      .rd_out  (rdata_o) \
    );

  if (MACRO == SP_FAKERAM7_2048X39) begin : gen_fakeram7_2048x39
    `IDN_SP_MACRO(fakeram7_2048x39)
  end else if (MACRO == SP_FAKERAM7_256X256) begin : gen_fakeram7_256x256
    `IDN_SP_MACRO(fakeram7_256x256)
  end else if (MACRO == SP_FAKERAM7_64X256) begin : gen_fakeram7_64x256
    `IDN_SP_MACRO(fakeram7_64x256)
  end else if (MACRO == SP_FAKERAM7_256X32) begin : gen_fakeram7_256x32
    `IDN_SP_MACRO(fakeram7_256x32)
  end else if (MACRO == SP_FAKERAM7_128X64) begin : gen_fakeram7_128x64
    `IDN_SP_MACRO(fakeram7_128x64)
  end else if (MACRO == SP_FAKERAM_256X128) begin : gen_fakeram_256x128
    `IDN_SP_MACRO(fakeram_256x128)
  end else if (MACRO == SP_FAKERAM_256X64) begin : gen_fakeram_256x64
    `IDN_SP_MACRO(fakeram_256x64)
  end else if (MACRO == SP_FAKERAM_512X8) begin : gen_fakeram_512x8
    `IDN_SP_MACRO(fakeram_512x8)
  end else begin : gen_macro_check
    $error("idn_ram_1p_asap7_macro: unknown MACRO");
  end

  `undef IDN_SP_MACRO

endmodule
