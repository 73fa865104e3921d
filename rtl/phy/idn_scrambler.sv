// idn_scrambler: keystream generator of the page-seeded scrambler (idn_enc_pkg, comment
// above scramble_seed): the 16-bit Fibonacci LFSR x^16 + x^15 + x^13 + x^4 + 1 advanced
// STEPS steps per cycle. The STEPS-step output and next-state functions are flattened XOR
// matrices computed at elaboration from the one-step definition.
// keystream_o is the keystream of the current state: output bit i of the LFSR goes to byte
// i/8, bit 7 - i%8 (byte k in bits [8k+7:8k]), so byte 0 bit 7 is the first output bit.
// load_i sets the state to seed_i; advance_i moves it STEPS steps (load wins).
// Latency: keystream_o is valid in the cycle after load_i and after each advance_i.
module idn_scrambler #(
    parameter int unsigned STEPS = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             load_i,
    input  logic [     15:0] seed_i,
    input  logic             advance_i,
    output logic [STEPS-1:0] keystream_o
);

  localparam int unsigned LFSR_BITS = 16;
  localparam int unsigned BYTE_BITS = 8;
  // Feedback taps of one step: s = {s[14:0], s[15] ^ s[14] ^ s[12] ^ s[3]}.
  localparam int unsigned TAP_0 = 15;
  localparam int unsigned TAP_1 = 14;
  localparam int unsigned TAP_2 = 12;
  localparam int unsigned TAP_3 = 3;

  typedef logic [LFSR_BITS-1:0] lfsr_t;

  if (STEPS < 1 || (STEPS % BYTE_BITS) != 0) begin : gen_steps_check
    $error("idn_scrambler: STEPS must be a positive multiple of 8");
  end

  // Runs the LFSR symbolically: entry k of `state` is the set of initial state bits whose
  // XOR is state bit k after the steps so far. Returns state bit `bit_pos` after `steps`.
  function automatic lfsr_t mask_after(input int unsigned steps, input int unsigned bit_pos);
    lfsr_t state[LFSR_BITS];
    lfsr_t feedback;
    for (int unsigned k = 0; k < LFSR_BITS; k++) begin
      state[k] = lfsr_t'(1) << k;
    end
    for (int unsigned i = 0; i < steps; i++) begin
      feedback = state[TAP_0] ^ state[TAP_1] ^ state[TAP_2] ^ state[TAP_3];
      for (int unsigned k = LFSR_BITS - 1; k > 0; k--) begin
        state[k] = state[k-1];
      end
      state[0] = feedback;
    end
    feedback = '0;
    for (int unsigned k = 0; k < LFSR_BITS; k++) begin
      if (k == bit_pos) begin
        feedback = state[k];
      end
    end
    return feedback;
  endfunction

  // Keystream bit position of output step i (and the step of a position: the map is its
  // own inverse).
  function automatic int unsigned ks_pos(input int unsigned i);
    return BYTE_BITS * (i / BYTE_BITS) + (BYTE_BITS - 1) - (i % BYTE_BITS);
  endfunction

  lfsr_t state_q;
  lfsr_t state_next;

  for (genvar j = 0; j < STEPS; j++) begin : gen_keystream
    localparam lfsr_t MASK = mask_after(ks_pos(j), LFSR_BITS - 1);
    assign keystream_o[j] = ^(state_q & MASK);
  end

  for (genvar k = 0; k < LFSR_BITS; k++) begin : gen_next
    localparam lfsr_t MASK = mask_after(STEPS, k);
    assign state_next[k] = ^(state_q & MASK);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= lfsr_t'(1);
    end else if (load_i) begin
      state_q <= seed_i;
    end else if (advance_i) begin
      state_q <= state_next;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_state_never_zero :
  assert property (@(posedge clk_i) state_q != '0);
`endif

endmodule
