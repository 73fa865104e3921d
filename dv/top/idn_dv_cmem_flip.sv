// idn_dv_cmem_flip: bound into every idn_ram_2clk; serves the head of
// idn_dv_cfg_pkg::cmem_flip_q when the request's path names this instance (its instance
// path ends with the request's path). A request for the stored word now flips nbits
// distinct bits of the row at the next rising edge; one with at_write waits for the next
// write of the row (of any row when row is -1) and flips the word at the falling edge after
// that write, so the first read of the word after its write sees the flip. Bit positions
// are the request's, or random and distinct. Requests of cmem_flip_any_q are taken in the
// same way but by the first that names this instance, wherever it stands in that queue,
// so that several RAMs can be armed for one write. Each flip is logged in cmem_flip_log. It
// reads and writes the array through the RAM model's generate block (simulation model
// without macros).
module idn_dv_cmem_flip #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned WIDTH = 1
) (
    input logic        clk_i,
    input logic        wr_en_i,
    input logic [31:0] wr_addr_i
);
  string                          my_path;
  bit                             armed;
  idn_dv_cfg_pkg::cmem_flip_req_t req;
  int unsigned                    wrow;

  initial begin
    // The path of the RAM wrapper instance (this module's path without its own name).
    my_path = $sformatf("%m");
    for (int i = my_path.len() - 1; i >= 0; i--) begin
      if (my_path[i] == ".") begin
        my_path = my_path.substr(0, i - 1);
        break;
      end
    end
    armed = 0;
  end

  function automatic void flip_row(int unsigned row);
    idn_dv_cfg_pkg::cmem_flip_rec_t rec;
    int unsigned                    b0;
    int unsigned                    b1;
    b0 = (req.bit0 >= 0) ? (int'(req.bit0) % WIDTH) : ($urandom % WIDTH);
    b1 = (req.bit1 >= 0) ? (int'(req.bit1) % WIDTH) : ((b0 + 1 + $urandom % (WIDTH - 1)) % WIDTH);
    if (row >= DEPTH) return;
    gen_array.mem_q[row][b0] = ~gen_array.mem_q[row][b0];
    if (req.nbits > 1 && b1 != b0) gen_array.mem_q[row][b1] = ~gen_array.mem_q[row][b1];
    rec.path  = my_path;
    rec.row   = row;
    rec.bit0  = b0;
    rec.bit1  = b1;
    rec.nbits = req.nbits;
    rec.width = WIDTH;
    rec.at    = $realtime;
    idn_dv_cfg_pkg::cmem_flip_log.push_back(rec);
  endfunction

  always @(posedge clk_i) begin
    if (armed) begin
      if (wr_en_i && (req.row < 0 || wr_addr_i == 32'(req.row))) begin
        wrow = wr_addr_i;
        @(negedge clk_i);
        flip_row(wrow);
        armed = 0;
      end
    end else if (idn_dv_cfg_pkg::cmem_flip_q.size() != 0 && idn_dv_cfg_pkg::path_ends_with(
            my_path, idn_dv_cfg_pkg::cmem_flip_q[0].path
        )) begin
      req = idn_dv_cfg_pkg::cmem_flip_q.pop_front();
      if (req.at_write) armed = 1;
      else if (req.row >= 0) flip_row(req.row);
    end else begin
      foreach (idn_dv_cfg_pkg::cmem_flip_any_q[i]) begin
        if (idn_dv_cfg_pkg::path_ends_with(my_path, idn_dv_cfg_pkg::cmem_flip_any_q[i].path)) begin
          req = idn_dv_cfg_pkg::cmem_flip_any_q[i];
          idn_dv_cfg_pkg::cmem_flip_any_q.delete(i);
          if (req.at_write) armed = 1;
          else if (req.row >= 0) flip_row(req.row);
          break;
        end
      end
    end
  end
endmodule
