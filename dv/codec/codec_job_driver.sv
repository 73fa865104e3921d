// codec_job_driver: drives one job input of idn_codec, either decode port `port` (the
// C inputs from the PHY adapters) or the encode input (is_enc). Jobs come from a queue;
// valid is held with a stable payload until ready, with random idle cycles between jobs
// (idle_pct percent per cycle). A reset drops the current job and the queue. A decode
// port's jobs get the port's sector sequence numbers (seq) in the order they are taken
// from the queue, the order the bench top streams their slots, from zero after a reset.
// With manual set the driver leaves the port to a test's codec_rx_driver.
class codec_job_driver;

  virtual codec_if vif;
  bit              is_enc;
  int              port;
  int              idle_pct;
  codec_job_t      queue            [$];
  bit              busy;
  codec_job_t      cur;
  longint          sent;
  longint          last_accept_edge;
  seq_t            seq_next;
  bit              manual;

  function new(virtual codec_if vif, bit is_enc, int port);
    this.vif = vif;
    this.is_enc = is_enc;
    this.port = port;
    idle_pct = 0;
    busy = 0;
    sent = 0;
    last_accept_edge = -1;
    seq_next = '0;
    manual = 0;
  endfunction

  function void push(codec_job_t job);
    queue.push_back(job);
  endfunction

  function bit idle();
    return !busy && queue.size() == 0;
  endfunction

  function void flush();
    queue.delete();
    busy = 0;
    seq_next = '0;
  endfunction

  local function void set_valid(bit valid, codec_job_t job);
    if (is_enc) begin
      vif.enc_job_valid = valid;
      vif.enc_job = job;
    end else begin
      vif.dec_job_valid[port] = valid;
      vif.dec_job[port] = job;
    end
  endfunction

  local function bit ready();
    return is_enc ? (vif.enc_job_ready === 1'b1) : (vif.dec_job_ready[port] === 1'b1);
  endfunction

  task run();
    set_valid(1'b0, codec_job_t'($urandom));
    forever begin
      vif.drive_point();
      if (manual) continue;
      if (!vif.rst_ni) begin
        flush();
        set_valid(1'b0, codec_job_t'($urandom));
        continue;
      end
      if (!busy && queue.size() != 0 && $urandom_range(99) >= idle_pct) begin
        cur  = queue.pop_front();
        busy = 1;
        if (!is_enc) begin
          cur.seq  = seq_next;
          seq_next = seq_next + 1'b1;
        end
      end
      // Payload is random while valid is low: the design must not look at it.
      set_valid(busy, busy ? cur : codec_job_t'({$urandom, $urandom}));
      vif.sample_point();
      if (busy && ready()) begin
        busy = 0;
        sent++;
        last_accept_edge = vif.edge_no + 1;
      end
    end
  endtask

endclass
