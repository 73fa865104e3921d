// idn_seq_die_din: confirm hold of a program's data-in, between the phase engine and the
// bus. A program confirm (11h, 15h, 10h) goes to the bus only once every data-in sent
// before it has ended (PEV_DIN_END), so that a double-bit buffer error of the data sent
// (PEV_DIN_END with PEV_DATA_BUF_ECC) is known before the die is told to program. Until
// then the die keeps the bus and gets one-cycle waits in place of the confirm (the phase
// stays whole on the bus). With an error the confirm is not sent: a CE off ends the phase
// in its place (drop_o with its acceptance) and the operation flow ends the program.
// Latency: the confirm leaves the cycle after the last data-in's end; filling waits add
// the adapter's data-in end latency (a few cycles) per confirm.
// Handshakes: eng_req_i/eng_pop_i from the phase engine; bus_req_o/pop_o/pop_fire_i to
// the bus (held until accepted); eng_fire_o is the engine's acceptance. abort_i (channel
// flush) ends the hold.
module idn_seq_die_din #(
    parameter idn_cfg_pkg::idn_cfg_t CFG      = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   phy_op_t = logic
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    // Program job of the operation flow
    input  logic    start_i,        // a program's first job starts
    input  logic    prog_i,         // the phase engine runs a program job
    input  logic    abort_i,        // channel flush
    // Adapter events of this die
    input  logic    evt_din_end_i,
    input  logic    evt_din_ecc_i,  // with evt_din_end_i: a double-bit buffer error
    // Phase engine side
    input  logic    eng_req_i,
    input  phy_op_t eng_pop_i,
    output logic    eng_fire_o,
    // Bus side
    output logic    bus_req_o,
    output phy_op_t pop_o,
    input  logic    pop_fire_i,
    // A buffer error ended the data-in: the confirm's CE off was accepted (pulse)
    output logic    drop_o,
    output logic    ecc_o           // a data-in of this program met a buffer error
);

  import idn_enc_pkg::*;

  localparam int unsigned SECTORS = CFG.page_sectors;
  localparam int unsigned CNT_BITS = $clog2(2 * SECTORS + 1);
  localparam logic [15:0] FILL_CYCLES = 16'd1;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_din: invalid configuration");
  end
  if ($bits(phy_op_t) <= 1) begin : gen_type_check
    $error("idn_seq_die_din: phy_op_t must be overridden");
  end

  logic    [CNT_BITS-1:0] din_open_q;  // data-ins sent whose end has not come
  logic                   ecc_q;
  logic                   fill_q;  // a filling wait is offered and not yet accepted
  logic                   is_cf;
  logic                   din_fire;
  logic                   offer_fill;
  logic                   offer_drop;
  phy_op_t                fill_op;
  phy_op_t                drop_op;

  assign is_cf      = prog_i && eng_req_i && (eng_pop_i.kind == POP_CMD) &&
                      ((eng_pop_i.byte_val == 8'(OPC_PROG_2)) ||
                       (eng_pop_i.byte_val == 8'(OPC_PROG_CACHE)) ||
                       (eng_pop_i.byte_val == 8'(OPC_PROG_2PLANE)));
  assign offer_fill = is_cf && ((din_open_q != '0) || fill_q);
  assign offer_drop = is_cf && !offer_fill && ecc_q;
  assign eng_fire_o = pop_fire_i && !offer_fill && !offer_drop;
  assign din_fire = eng_fire_o && (eng_pop_i.kind == POP_DIN);
  assign drop_o = offer_drop && pop_fire_i;
  assign ecc_o = ecc_q;
  assign bus_req_o = eng_req_i;

  always_comb begin : held_ops
    fill_op             = eng_pop_i;
    fill_op.kind        = POP_WAIT;
    fill_op.wait_cycles = FILL_CYCLES;
    drop_op             = eng_pop_i;
    drop_op.kind        = POP_CE_OFF;
  end

  assign pop_o = offer_fill ? fill_op : (offer_drop ? drop_op : eng_pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      din_open_q <= '0;
    end else if (start_i || abort_i) begin
      din_open_q <= '0;
    end else if (din_fire && !evt_din_end_i) begin
      din_open_q <= din_open_q + 1'b1;
    end else if (!din_fire && evt_din_end_i && (din_open_q != '0)) begin
      din_open_q <= din_open_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= 1'b0;
    end else if (start_i) begin
      ecc_q <= 1'b0;
    end else if (evt_din_end_i && evt_din_ecc_i) begin
      ecc_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= 1'b0;
    end else if (abort_i) begin
      fill_q <= 1'b0;
    end else begin
      fill_q <= offer_fill && !pop_fire_i;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_din_end_only_when_open :
  assert property (@(posedge clk_i) (evt_din_end_i && !din_fire) |-> (din_open_q != '0));
  assert_open_count_in_range :
  assert property (@(posedge clk_i) din_open_q <= CNT_BITS'(2 * SECTORS));
  assert_confirm_only_after_every_din_end :
  assert property (@(posedge clk_i) (eng_fire_o && is_cf) |-> ((din_open_q == '0) && !ecc_q));
`endif

endmodule
