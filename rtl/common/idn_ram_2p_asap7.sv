// idn_ram_2p_asap7: ASAP7 mapping of idn_ram_2p. Tiles a DEPTH x WIDTH array with the
// one-read one-write register-file macro of least area (idn_ram_asap7_pkg::best_rf_macro):
// COLS macros side by side cover the width, ROWS of them the depth. A write enables the
// addressed row only, with the write mask all ones; a read enables the addressed row and
// registers it (on rd_clk_i) to select the read data after the macros. The macros' write
// clock is wr_clk_i and their read clock rd_clk_i (one clock for idn_ram_2p).
// Latency: read data one cycle after rd_en_i, holding until the next read; a read of the
// address written in the same cycle of one clock returns the old data (the macro's
// behaviour).
module idn_ram_2p_asap7 #(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    // Write port
    input  logic                 wr_clk_i,
    input  logic                 wr_en_i,
    input  logic [ADDR_BITS-1:0] wr_addr_i,
    input  logic [    WIDTH-1:0] wr_data_i,
    // Read port
    input  logic                 rd_clk_i,
    input  logic                 rd_en_i,
    input  logic [ADDR_BITS-1:0] rd_addr_i,
    output logic [    WIDTH-1:0] rd_data_o
);

  import idn_ram_asap7_pkg::*;

  localparam int unsigned MACRO = best_rf_macro(DEPTH, WIDTH);
  localparam int unsigned M_DEPTH = rf_info(MACRO).depth;
  localparam int unsigned M_WIDTH = rf_info(MACRO).width;
  localparam int unsigned M_ADDR_BITS = $clog2(M_DEPTH);
  localparam int unsigned ROWS = ceil_div(DEPTH, M_DEPTH);
  localparam int unsigned COLS = ceil_div(WIDTH, M_WIDTH);
  localparam int unsigned PAD_WIDTH = COLS * M_WIDTH;
  localparam int unsigned ROW_BITS = (ROWS <= 2) ? 1 : $clog2(ROWS);
  localparam int unsigned EXT_BITS = ADDR_BITS + M_ADDR_BITS;

  logic [ EXT_BITS-1:0] wr_addr_ext;
  logic [ EXT_BITS-1:0] rd_addr_ext;
  logic [ ROW_BITS-1:0] wr_row;
  logic [ ROW_BITS-1:0] rd_row;
  logic [ ROW_BITS-1:0] rd_row_q;
  logic [     ROWS-1:0] row_wen;
  logic [     ROWS-1:0] row_ren;
  logic [PAD_WIDTH-1:0] wr_data_pad;
  logic [PAD_WIDTH-1:0] row_rdata   [ROWS];
  logic [PAD_WIDTH-1:0] rd_data_pad;

  assign wr_addr_ext = EXT_BITS'(wr_addr_i);
  assign rd_addr_ext = EXT_BITS'(rd_addr_i);
  assign wr_data_pad = PAD_WIDTH'(wr_data_i);

  if (ROWS > 1) begin : gen_rows
    assign wr_row = ROW_BITS'(wr_addr_ext >> M_ADDR_BITS);
    assign rd_row = ROW_BITS'(rd_addr_ext >> M_ADDR_BITS);
  end else begin : gen_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  always_comb begin
    row_wen = '0;
    row_ren = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      row_wen[r] = wr_en_i && (32'(wr_row) == r);
      row_ren[r] = rd_en_i && (32'(rd_row) == r);
    end
  end

  // Read row select: a datapath register loaded with each read.
  always_ff @(posedge rd_clk_i) begin
    if (rd_en_i) begin
      rd_row_q <= rd_row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : gen_row
    for (genvar c = 0; c < COLS; c++) begin : gen_col
      idn_ram_2p_asap7_macro #(
          .MACRO(MACRO)
      ) u_macro (
          .wr_clk_i (wr_clk_i),
          .wr_en_i  (row_wen[r]),
          .wr_addr_i(wr_addr_ext[M_ADDR_BITS-1:0]),
          .wr_data_i(wr_data_pad[c*M_WIDTH+:M_WIDTH]),
          .rd_clk_i (rd_clk_i),
          .rd_en_i  (row_ren[r]),
          .rd_addr_i(rd_addr_ext[M_ADDR_BITS-1:0]),
          .rd_data_o(row_rdata[r][c*M_WIDTH+:M_WIDTH])
      );
    end
  end

  assign rd_data_pad = row_rdata[rd_row_q];
  assign rd_data_o   = rd_data_pad[WIDTH-1:0];

  if (PAD_WIDTH > WIDTH) begin : gen_pad_unused
    logic unused_pad;
    assign unused_pad = ^rd_data_pad[PAD_WIDTH-1:WIDTH];
  end
  if (EXT_BITS > M_ADDR_BITS + ROW_BITS) begin : gen_addr_unused
    logic unused_addr;
    assign unused_addr = ^{wr_addr_ext[EXT_BITS-1:M_ADDR_BITS+ROW_BITS],
                           rd_addr_ext[EXT_BITS-1:M_ADDR_BITS+ROW_BITS]};
  end

`ifndef SYNTHESIS
  assert_wr_addr_in_range :
  assert property (@(posedge wr_clk_i) wr_en_i |-> (32'(wr_addr_i) < DEPTH));
  assert_rd_addr_in_range :
  assert property (@(posedge rd_clk_i) rd_en_i |-> (32'(rd_addr_i) < DEPTH));
`endif

endmodule
