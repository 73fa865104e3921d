// idn_ram_1p: single-port synchronous RAM wrapper, one read or one write per cycle.
// Read data appears one cycle after ce_i && !we_i and holds until the next read.
// Simulation and generic synthesis use the behavioural array below. With IDN_ASAP7_MACROS
// defined in synthesis (or IDN_ASAP7_MACROS_SIM in simulation, with the macro models of
// rtl/common/tech/asap7), arrays over MACRO_MIN_BITS bits are tiled with ASAP7 platform
// macros by idn_ram_1p_asap7; smaller arrays stay flops.
module idn_ram_1p #(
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

  // Largest array the synthesis flow infers as flops.
  localparam int unsigned MACRO_MIN_BITS = 4096;

`ifdef SYNTHESIS
`ifdef IDN_ASAP7_MACROS
  `define IDN_RAM_1P_MACROS
`endif
`endif
`ifdef IDN_ASAP7_MACROS_SIM
  `define IDN_RAM_1P_MACROS
`endif

`ifdef IDN_RAM_1P_MACROS
  localparam bit MACROS_ON = 1'b1;
  `undef IDN_RAM_1P_MACROS
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ON && ((DEPTH * WIDTH) > MACRO_MIN_BITS);

  if (DEPTH < 1 || WIDTH < 1) begin : gen_size_check
    $error("idn_ram_1p: DEPTH and WIDTH must be at least 1");
  end

  if (USE_MACROS) begin : gen_macros
    idn_ram_1p_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .clk_i  (clk_i),
        .ce_i   (ce_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : gen_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (ce_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
