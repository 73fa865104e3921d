// idn_xor_tap: the accumulate taps of the XOR unit. A buffer write of the DMA's H2B port
// (tap) whose frame is bound to a stripe and whose word is one the XOR covers becomes an
// accumulate operation on the stripe's accumulator entry (the bytes of the last covered
// word past the metadata masked to zero); an encode job of a bound frame without
// meta_in_slot becomes an accumulate of its address record into the stripe's
// address-record entry.
// Latency: the frame lookup is made on the tap's cycle t against the bindings of that
// cycle; the operation leaves registered in t+1 on a port without ready.
// Handshakes: tap_valid_i and enc_valid_i have no ready (one of each per cycle).
module idn_xor_tap #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   buf_req_t   = logic,
    parameter  type                   codec_job_t = logic,
    localparam int unsigned           FRAMES      = idn_cfg_pkg::num_frames(CFG),
    localparam int unsigned           STRIPES     = idn_xor_pkg::stripes(CFG),
    localparam int unsigned           IDX_BITS    = idn_enc_pkg::XOR_IDX_BITS,
    localparam int unsigned           ACC_WORDS   = idn_xor_pkg::acc_words(CFG),
    localparam int unsigned           ACC_BITS    = idn_cfg_pkg::clog2_min1(ACC_WORDS),
    localparam int unsigned           META_WORDS  = idn_xor_pkg::meta_words(CFG),
    localparam int unsigned           META_BITS   = idn_cfg_pkg::clog2_min1(META_WORDS),
    localparam int unsigned           META_WIDTH  = 8 * CFG.meta_bytes
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Buffer writes of the DMA's H2B port, as accepted by the buffer
    input  logic                               tap_valid_i,
    input  buf_req_t                           tap_i,
    // Encode jobs, as accepted by the codec
    input  logic                               enc_valid_i,
    input  codec_job_t                         enc_i,
    // Frame bindings: frame f holds a data page of stripe fr_stripe_i[f]
    input  logic       [           FRAMES-1:0] fr_bound_i,
    input  logic       [         IDX_BITS-1:0] fr_stripe_i [FRAMES],
    // Accumulate operations (port A of the two accumulator RAMs)
    output logic                               acc_valid_o,
    output logic       [         ACC_BITS-1:0] acc_addr_o,
    output logic       [CFG.axi_data_bits-1:0] acc_data_o,
    output logic                               meta_valid_o,
    output logic       [        META_BITS-1:0] meta_addr_o,
    output logic       [       META_WIDTH-1:0] meta_data_o
);

  import idn_cfg_pkg::*;

  localparam int unsigned DATA_BITS = CFG.axi_data_bits;
  localparam int unsigned SEC_BITS = sector_bits(CFG);
  localparam int unsigned FRAME_BITS = frame_bits(CFG);
  localparam int unsigned XW = idn_xor_pkg::xor_words(CFG);
  localparam int unsigned EW = idn_xor_pkg::entry_words(CFG);

  if (!idn_xor_pkg::xor_cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_xor_tap: invalid configuration");
  end
  if ($bits(buf_req_t) <= 1 || $bits(codec_job_t) <= 1) begin : gen_type_check
    $error("idn_xor_tap: buf_req_t and codec_job_t must be overridden");
  end
  if (STRIPES > (1 << IDX_BITS)) begin : gen_stripe_check
    $error("idn_xor_tap: more stripes than the stripe index names");
  end

  // Bytes of the last covered word that hold data or metadata; the rest is masked.
  localparam logic [DATA_BITS-1:0] LAST_MASK = DATA_BITS'(idn_xor_pkg::last_word_mask(CFG));

  // ---------------------------------------------------------------------------------------
  // Data tap: frame lookup (one-hot select by the slot's frame bits), address and mask.
  // ---------------------------------------------------------------------------------------
  logic [FRAME_BITS-1:0] tap_frame;
  logic [  SEC_BITS-1:0] tap_sector;
  logic                  tap_bound;
  logic [  IDX_BITS-1:0] tap_stripe;
  logic                  tap_hit;
  logic [  ACC_BITS-1:0] tap_addr;
  logic [ DATA_BITS-1:0] tap_data;

  assign tap_frame = FRAME_BITS'(tap_i.slot >> SEC_BITS);
  assign tap_sector = SEC_BITS'(tap_i.slot);
  assign tap_bound = fr_bound_i[tap_frame];
  assign tap_stripe = fr_stripe_i[tap_frame];
  assign tap_hit = tap_valid_i && tap_i.we && tap_bound && (32'(tap_i.word) < XW);
  assign tap_addr   = ACC_BITS'(tap_stripe) * ACC_BITS'(EW) + ACC_BITS'(tap_sector) *
                      ACC_BITS'(XW) + ACC_BITS'(tap_i.word);
  assign tap_data = (32'(tap_i.word) == XW - 1) ? (tap_i.wdata & LAST_MASK) : tap_i.wdata;

  // ---------------------------------------------------------------------------------------
  // Encode tap: the address record of an encode job whose metadata is not in the slot.
  // ---------------------------------------------------------------------------------------
  logic [FRAME_BITS-1:0] enc_frame;
  logic [  SEC_BITS-1:0] enc_sector;
  logic                  enc_hit;
  logic [ META_BITS-1:0] enc_addr;

  assign enc_frame = FRAME_BITS'(enc_i.slot >> SEC_BITS);
  assign enc_sector = SEC_BITS'(enc_i.slot);
  assign enc_hit    = enc_valid_i && (enc_i.mode == idn_enc_pkg::CODEC_ENC) &&
                      !enc_i.meta_in_slot && fr_bound_i[enc_frame];
  assign enc_addr   = META_BITS'(fr_stripe_i[enc_frame]) * META_BITS'(CFG.page_sectors) +
                      META_BITS'(enc_sector);

  // The encode job's other fields (tag, t, zero count) are not the unit's.
  logic unused_enc_fields;
  assign unused_enc_fields = ^enc_i;

  // ---------------------------------------------------------------------------------------
  // Output registers: valid is control (reset), address and data are datapath.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_o  <= 1'b0;
      meta_valid_o <= 1'b0;
    end else begin
      acc_valid_o  <= tap_hit;
      meta_valid_o <= enc_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_hit) begin
      acc_addr_o <= tap_addr;
      acc_data_o <= tap_data;
    end
    if (enc_hit) begin
      meta_addr_o <= enc_addr;
      meta_data_o <= enc_i.meta;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_tap_slot_in_range :
  assert property (@(posedge clk_i) tap_valid_i |-> (32'(tap_i.slot) < CFG.buf_sectors));
  assert_tap_is_write :
  assert property (@(posedge clk_i) tap_valid_i |-> tap_i.we);
  assert_bound_frame_names_open_stripe :
  assert property (@(posedge clk_i) tap_hit |-> (32'(tap_stripe) < STRIPES));
  assert_acc_addr_in_range :
  assert property (@(posedge clk_i) tap_hit |-> (32'(tap_addr) < ACC_WORDS));
  assert_meta_addr_in_range :
  assert property (@(posedge clk_i) enc_hit |-> (32'(enc_addr) < META_WORDS));
`endif

endmodule
