// idn_dv_res_probe: bound into the buffer manager and the front end's tag table, copies the
// count of free frames and the busy bit of every tag into idn_dv_cfg_pkg each core cycle,
// so the environment can check at the end of a test that every frame is back in the free
// list and the tag table is empty (state the status registers do not show). Ports wider
// than the bound signals; the unused high bits read zero.
module idn_dv_res_probe (
    input logic         clk_i,
    input logic         rst_ni,
    // Bound signals.
    input logic [ 31:0] free_frames_i,
    input logic         free_frames_present_i,
    input logic [255:0] tags_busy_i,
    input logic         tags_present_i
);
  always @(posedge clk_i) begin
    if (free_frames_present_i) begin
      idn_dv_cfg_pkg::probe_free_frames = free_frames_i;
      idn_dv_cfg_pkg::probe_free_seen   = rst_ni;
    end
    if (tags_present_i) begin
      idn_dv_cfg_pkg::probe_tags_busy = tags_busy_i;
      idn_dv_cfg_pkg::probe_tags_seen = rst_ni;
    end
  end
endmodule
