// idn_ram_1p_asap7: ASAP7 mapping of idn_ram_1p. Tiles a DEPTH x WIDTH array with the
// single-port platform macro of least area (idn_ram_asap7_pkg::best_sp_macro): COLS macros
// side by side cover the width, ROWS of them the depth. Only the addressed row is enabled;
// the row of a read is registered with it and selects the read data after the macros.
// Latency: read data one cycle after ce_i && !we_i, as idn_ram_1p. It holds until the next
// read because the macros hold rd_out while not read and the row select changes only on
// a read. Bits past WIDTH in the last column are written zero and not read.
module idn_ram_1p_asap7 #(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  import idn_ram_asap7_pkg::*;

  localparam int unsigned MACRO = best_sp_macro(DEPTH, WIDTH);
  localparam int unsigned M_DEPTH = sp_info(MACRO).depth;
  localparam int unsigned M_WIDTH = sp_info(MACRO).width;
  localparam int unsigned M_ADDR_BITS = $clog2(M_DEPTH);
  localparam int unsigned ROWS = ceil_div(DEPTH, M_DEPTH);
  localparam int unsigned COLS = ceil_div(WIDTH, M_WIDTH);
  localparam int unsigned PAD_WIDTH = COLS * M_WIDTH;
  localparam int unsigned ROW_BITS = (ROWS <= 2) ? 1 : $clog2(ROWS);
  localparam int unsigned EXT_BITS = ADDR_BITS + M_ADDR_BITS;

  logic [   EXT_BITS-1:0] addr_ext;
  logic [M_ADDR_BITS-1:0] macro_addr;
  logic [   ROW_BITS-1:0] row;
  logic [   ROW_BITS-1:0] rd_row_q;
  logic [       ROWS-1:0] row_ce;
  logic [  PAD_WIDTH-1:0] wdata_pad;
  logic [  PAD_WIDTH-1:0] row_rdata  [ROWS];
  logic [  PAD_WIDTH-1:0] rdata_pad;

  assign addr_ext   = EXT_BITS'(addr_i);
  assign macro_addr = addr_ext[M_ADDR_BITS-1:0];
  assign wdata_pad  = PAD_WIDTH'(wdata_i);

  if (ROWS > 1) begin : gen_rows
    assign row = ROW_BITS'(addr_ext >> M_ADDR_BITS);
  end else begin : gen_one_row
    assign row = '0;
  end

  always_comb begin
    row_ce = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      row_ce[r] = ce_i && (32'(row) == r);
    end
  end

  // Read row select: a datapath register loaded with each read.
  always_ff @(posedge clk_i) begin
    if (ce_i && !we_i) begin
      rd_row_q <= row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : gen_row
    for (genvar c = 0; c < COLS; c++) begin : gen_col
      idn_ram_1p_asap7_macro #(
          .MACRO(MACRO)
      ) u_macro (
          .clk_i  (clk_i),
          .ce_i   (row_ce[r]),
          .we_i   (we_i),
          .addr_i (macro_addr),
          .wdata_i(wdata_pad[c*M_WIDTH+:M_WIDTH]),
          .rdata_o(row_rdata[r][c*M_WIDTH+:M_WIDTH])
      );
    end
  end

  assign rdata_pad = row_rdata[rd_row_q];
  assign rdata_o   = rdata_pad[WIDTH-1:0];

  if (PAD_WIDTH > WIDTH) begin : gen_pad_unused
    logic unused_pad;
    assign unused_pad = ^rdata_pad[PAD_WIDTH-1:WIDTH];
  end
  if (EXT_BITS > M_ADDR_BITS + ROW_BITS) begin : gen_addr_unused
    logic unused_addr;
    assign unused_addr = ^addr_ext[EXT_BITS-1:M_ADDR_BITS+ROW_BITS];
  end

`ifndef SYNTHESIS
  assert_addr_in_range :
  assert property (@(posedge clk_i) ce_i |-> (32'(addr_i) < DEPTH));
`endif

endmodule
