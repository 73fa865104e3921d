// idn_seq_op_enc: bus-operation encoder of one channel, after the bus multiplexer, so the
// lookups that every die context would otherwise repeat are made once per channel. The
// die contexts send a command as its opcode table index (idn_seq_pkg::OPC_IN_BYTE), a data
// transfer of one ECC codeword with len zero (idn_seq_pkg::LEN_CODEWORD) and a feature
// write with the retry table entry plus one in feat_data, zero for the default
// (idn_seq_pkg::FEAT_DEFAULT); the encoder puts in the opcode, codeword_bytes(t) and the
// feature parameters from the registers. Every other field passes unchanged.
// Latency: combinational (the channel's register slice follows).
// Handshakes: none (a function of the op).
module idn_seq_op_enc #(
    parameter idn_cfg_pkg::idn_cfg_t CFG      = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   phy_op_t = logic
) (
    // Registers
    input  idn_enc_pkg::idn_regs_t regs_i,
    // Op from the bus multiplexer, and encoded
    input  phy_op_t                op_i,
    output phy_op_t                op_o
);

  import idn_enc_pkg::*;

  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned T_ENTRIES = 1 << idn_cfg_pkg::T_BITS;
  localparam int unsigned LEN_BITS = 16;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_op_enc: invalid configuration");
  end
  if ($bits(phy_op_t) <= 1) begin : gen_type_check
    $error("idn_seq_op_enc: phy_op_t must be overridden");
  end

  // Bytes moved by an ECC transfer at capability t: codeword_bytes(t), a constant table.
  function automatic logic [T_ENTRIES-1:0][LEN_BITS-1:0] cw_len_table();
    logic [T_ENTRIES-1:0][LEN_BITS-1:0] table_v;
    for (int unsigned t = 0; t < T_ENTRIES; t++) begin
      table_v[t] = LEN_BITS'(idn_cfg_pkg::codeword_bytes(CFG, (t <= T_MAX) ? t : T_MAX));
    end
    return table_v;
  endfunction

  localparam logic [T_ENTRIES-1:0][LEN_BITS-1:0] CW_LEN = cw_len_table();

  logic [4:0] feat_entry;

  assign feat_entry = op_i.feat_data[4:0];

  always_comb begin : encode
    op_o = op_i;
    unique case (op_i.kind)
      POP_CMD: op_o.byte_val = regs_i.opcode[op_i.byte_val[idn_seq_pkg::OPC_IDX_BITS-1:0]];
      POP_DOUT, POP_DIN: begin
        if (op_i.len == idn_seq_pkg::LEN_CODEWORD) begin
          op_o.len = CW_LEN[op_i.t];
        end
      end
      POP_FEAT: begin
        op_o.feat_data = (feat_entry == idn_seq_pkg::FEAT_DEFAULT) ? regs_i.retry_default :
                         regs_i.retry_table[4'(feat_entry - 1'b1)];
      end
      default: op_o = op_i;
    endcase
  end

  // Register fields and op fields the encoder passes without looking at them.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, op_i.feat_data};

endmodule
