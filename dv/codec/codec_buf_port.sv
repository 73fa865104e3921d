// codec_buf_port: model of one buffer-manager port as the codec sees it. Accepts word
// requests (ready random at ready_pct percent), applies writes at acceptance, and answers
// reads in request order with the data of the acceptance cycle, lat_min..lat_max cycles
// later (at least one cycle apart, never stalled: the port has no response ready).
// A reset drops every pending answer.
class codec_buf_port;

  typedef struct {
    longint due_edge;
    word_t  data;
    int     slot;
  } pending_t;

  virtual codec_if vif;
  codec_slot_mem   mem;
  int              port;
  bit              is_lane;
  int              ready_pct;
  int              lat_min;
  int              lat_max;
  longint          reads;
  longint          writes;
  pending_t        pending   [$];
  longint          last_due;

  function new(virtual codec_if vif, codec_slot_mem mem, int port);
    this.vif = vif;
    this.mem = mem;
    this.port = port;
    is_lane = port < int'(NUM_LANES);
    ready_pct = 100;
    lat_min = 2;
    lat_max = 6;
    reads = 0;
    writes = 0;
    last_due = 0;
  endfunction

  task run();
    vif.buf_req_ready[port] = 1'b0;
    vif.buf_rsp_valid[port] = 1'b0;
    vif.buf_rsp[port] = '0;
    forever begin
      vif.drive_point();
      if (!vif.rst_ni) begin
        pending.delete();
        last_due = 0;
        vif.buf_req_ready[port] = 1'b0;
        vif.buf_rsp_valid[port] = 1'b0;
        continue;
      end
      drive_outputs();
      vif.sample_point();
      sample_inputs();
    end
  endtask

  local task drive_outputs();
    // Answer for the coming edge.
    if (pending.size() != 0 && pending[0].due_edge == vif.edge_no + 1) begin
      pending_t p;
      p = pending.pop_front();
      vif.buf_rsp_valid[port] = 1'b1;
      vif.buf_rsp[port].rdata = p.data;
      vif.buf_rsp[port].ecc_err = 1'b0;  // the bench's buffer words carry no ECC errors
      if (is_lane) mem.last_lane_rsp_edge[p.slot] = p.due_edge;
    end else begin
      vif.buf_rsp_valid[port] = 1'b0;
      vif.buf_rsp[port] = buf_rsp_t'($urandom);
    end
    if (pending.size() != 0 && pending[0].due_edge <= vif.edge_no + 1) begin
      mem.error($sformatf("port %0d: read answer schedule slipped", port));
    end
    vif.buf_req_ready[port] = ($urandom_range(99) < ready_pct);
  endtask

  local task sample_inputs();
    buf_req_t req;
    longint   edge_no;
    if (!(vif.buf_req_valid[port] === 1'b1 && vif.buf_req_ready[port])) return;
    req = vif.buf_req[port];
    edge_no = vif.edge_no + 1;
    if (!mem.check_access(port, int'(req.slot), int'(req.word), req.we, edge_no)) return;
    if (req.we) begin
      mem.write_word(int'(req.slot), int'(req.word), req.wdata);
      writes++;
    end else begin
      pending_t p;
      longint   due;
      due = edge_no + longint'($urandom_range(lat_max, lat_min));
      if (due <= last_due) due = last_due + 1;
      last_due = due;
      p.due_edge = due;
      p.data = mem.read_word(int'(req.slot), int'(req.word));
      p.slot = int'(req.slot);
      pending.push_back(p);
      reads++;
    end
  endtask

endclass
