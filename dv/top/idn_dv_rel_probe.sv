// idn_dv_rel_probe: bound into idn_top on the codec's response port (codec_rsp_valid,
// codec_rsp_ready, codec_rsp), the point where a sector is released to the front end.
// While idn_dv_cfg_pkg::rel_record is set it logs every response handshake with the time of
// the rising edge that completes it, the response's tag and sector and whether it answers
// a decode job, for the decode latency figures (doc/architecture.rst, "Latency end points").
// A buffer bit flip armed for a (tag, sector) is turned into a request for one word of the
// released sector's slot at that handshake (idn_dv_cfg_pkg, "Bit flips in the sector
// buffer"): the sector is then in the buffer, corrected, and not yet read for the host.
// Armed with flip_on_enc, the request is made at the encode response of a program's
// sector instead: the sector is encoded in the buffer and its data-in has not started.
module idn_dv_rel_probe (
    input logic        clk_i,
    input logic        rst_ni,
    // Bound signals: the codec response handshake and its payload.
    input logic        valid_i,
    input logic        ready_i,
    input logic [31:0] tag_i,
    input logic [31:0] sector_i,
    input logic [31:0] slot_i,
    input logic        dec_i
);
  localparam int unsigned SLOT_WORDS = idn_cfg_pkg::slot_words(idn_dv_cfg_pkg::CFG);
  localparam int unsigned BANKS = idn_dv_cfg_pkg::CFG.buf_banks;

  always @(posedge clk_i) begin
    if (rst_ni && valid_i && ready_i && idn_dv_cfg_pkg::rel_record) begin
      idn_dv_cfg_pkg::rel_rec_t r;
      r.at     = $realtime;
      r.tag    = tag_i;
      r.sector = sector_i;
      r.dec    = dec_i;
      idn_dv_cfg_pkg::rel_log.push_back(r);
    end
    if (rst_ni && valid_i && ready_i && (dec_i != idn_dv_cfg_pkg::flip_on_enc) &&
        idn_dv_cfg_pkg::flip_armed &&
        tag_i == idn_dv_cfg_pkg::flip_tag && sector_i == idn_dv_cfg_pkg::flip_sector) begin
      idn_dv_cfg_pkg::flip_req_t f;
      int unsigned g;
      g = slot_i * SLOT_WORDS + idn_dv_cfg_pkg::flip_word;
      f.bank = g % BANKS;
      f.row = g / BANKS;
      f.nbits = idn_dv_cfg_pkg::flip_bits;
      idn_dv_cfg_pkg::flip_q.push_back(f);
      idn_dv_cfg_pkg::flip_armed = 0;
    end
  end
endmodule
