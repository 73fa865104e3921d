// idn_dv_buf_flip: bound into every idn_ram_1p; acts only in a bank RAM of the sector
// buffer (its instance path names gen_bank[<b>].u_bank.u_ram). At a rising edge with a
// request for its bank at the head of idn_dv_cfg_pkg::flip_q it flips nbits distinct
// random bits of the requested row of the RAM model's array (data and check bits alike,
// as a soft error in the SRAM would) and counts the request in flips_done. It reads the
// array through the RAM model's generate block (simulation model without macros).
module idn_dv_buf_flip #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned WIDTH = 1
) (
    input logic clk_i
);
  int bank;

  initial bank = idn_dv_cfg_pkg::bank_of_path($sformatf("%m"));

  always @(posedge clk_i) begin
    if (bank >= 0 && idn_dv_cfg_pkg::flip_q.size() != 0 &&
        idn_dv_cfg_pkg::flip_q[0].bank == 32'(bank)) begin
      idn_dv_cfg_pkg::flip_req_t f;
      int unsigned               b0;
      int unsigned               b1;
      f  = idn_dv_cfg_pkg::flip_q.pop_front();
      b0 = $urandom % WIDTH;
      b1 = (b0 + 1 + $urandom % (WIDTH - 1)) % WIDTH;
      if (f.row < DEPTH) begin
        gen_array.mem_q[f.row][b0] = ~gen_array.mem_q[f.row][b0];
        if (f.nbits > 1) gen_array.mem_q[f.row][b1] = ~gen_array.mem_q[f.row][b1];
        idn_dv_cfg_pkg::flips_done++;
      end
    end
  end
endmodule
