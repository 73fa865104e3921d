// idn_ram_2clk: two-port synchronous RAM wrapper with separate clocks, one write port on
// wr_clk_i and one read port on rd_clk_i (a dual-clock RAM). Read data appear one read
// clock after rd_en_i and hold until the next read. The two clocks may be unrelated: the
// user must not read an address in the read clock cycle in which it is written (a
// clock-domain crossing FIFO reads an entry only after its pointer has crossed). With one
// clock on both ports, a read of the address written in the same cycle returns the old
// data.
// Simulation and generic synthesis use the behavioural array below. With IDN_ASAP7_MACROS
// defined in synthesis (or IDN_ASAP7_MACROS_SIM in simulation, with the macro models of
// rtl/common/tech/asap7), arrays over MACRO_MIN_BITS bits are tiled with the ASAP7
// register-file macros (one read port on rclk, one write port on wclk) by
// idn_ram_2p_asap7; smaller arrays stay flops.
module idn_ram_2clk #(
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

  // Largest array the synthesis flow infers as flops.
  localparam int unsigned MACRO_MIN_BITS = 4096;

`ifdef SYNTHESIS
`ifdef IDN_ASAP7_MACROS
  `define IDN_RAM_2CLK_MACROS
`endif
`endif
`ifdef IDN_ASAP7_MACROS_SIM
  `define IDN_RAM_2CLK_MACROS
`endif

`ifdef IDN_RAM_2CLK_MACROS
  localparam bit MACROS_ON = 1'b1;
  `undef IDN_RAM_2CLK_MACROS
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ON && ((DEPTH * WIDTH) > MACRO_MIN_BITS);

  if (DEPTH < 1 || WIDTH < 1) begin : gen_size_check
    $error("idn_ram_2clk: DEPTH and WIDTH must be at least 1");
  end

  if (USE_MACROS) begin : gen_macros
    idn_ram_2p_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .wr_clk_i (wr_clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_clk_i (rd_clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
  end else begin : gen_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge wr_clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge rd_clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

`ifndef SYNTHESIS
  // The wrapper has no reset. A user's enables are defined from its reset on, and a reset
  // that is low from power-up (no falling edge) takes effect only at the first clock edge,
  // so the checks start at the second edge of each clock.
  bit wr_armed;
  bit rd_armed;

  initial begin
    wr_armed = 1'b0;
    rd_armed = 1'b0;
  end
  always @(posedge wr_clk_i) wr_armed <= 1'b1;
  always @(posedge rd_clk_i) rd_armed <= 1'b1;

  assert_wr_addr_in_range :
  assert property (@(posedge wr_clk_i) (wr_armed && wr_en_i) |-> (32'(wr_addr_i) < DEPTH));
  assert_rd_addr_in_range :
  assert property (@(posedge rd_clk_i) (rd_armed && rd_en_i) |-> (32'(rd_addr_i) < DEPTH));
`endif

endmodule
