// codec_rsp_monitor: drives rsp_ready_i (high ready_pct percent of cycles, the
// backpressure of the front end) and hands every response taken to the scoreboard with
// the edge it was taken on.
class codec_rsp_monitor;

  virtual codec_if     vif;
  int                  ready_pct;
  mailbox #(rsp_obs_t) out;
  longint              count;

  function new(virtual codec_if vif);
    this.vif = vif;
    ready_pct = 100;
    out = new();
    count = 0;
  endfunction

  task run();
    vif.rsp_ready = 1'b0;
    forever begin
      vif.drive_point();
      if (!vif.rst_ni) begin
        vif.rsp_ready = 1'b0;
        continue;
      end
      vif.rsp_ready = ($urandom_range(99) < ready_pct);
      vif.sample_point();
      if (vif.rsp_valid === 1'b1 && vif.rsp_ready) begin
        rsp_obs_t obs;
        obs.rsp = vif.rsp;
        obs.edge_no = vif.edge_no + 1;
        out.put(obs);
        count++;
      end
    end
  endtask

endclass
