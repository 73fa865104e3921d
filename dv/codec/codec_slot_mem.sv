// codec_slot_mem: the buffer contents seen by the codec, slot by slot, with the ownership
// of each slot by a job in flight. Tests load and inspect slots by backdoor; the buffer
// port models read and write whole words through it. Access by the design to a slot that
// no job owns is an error.
class codec_slot_mem;

  byte unsigned mem               [NUM_SLOTS]                                          [SLOT_BYTES];
  bit           owned             [NUM_SLOTS];
  longint       last_lane_rsp_edge[NUM_SLOTS];  // last lane-port read answer, per slot
  int           errors;

  function new();
    errors = 0;
    foreach (owned[s]) begin
      owned[s] = 0;
      last_lane_rsp_edge[s] = -1;
    end
  endfunction

  function void error(string msg);
    errors++;
    $display("ERROR: %0t: codec_slot_mem: %s", $time, msg);
  endfunction

  // Fill a slot: the given bytes, then random bytes to the slot end (the bytes past a
  // codeword are don't-care on the buffer side and must not influence the result).
  function void load(int slot, bytes_t b);
    for (int i = 0; i < int'(SLOT_BYTES); i++) begin
      mem[slot][i] = (i < b.size()) ? b[i] : byte'($urandom);
    end
  endfunction

  function void get(int slot, ref bytes_t b);
    b = new[SLOT_BYTES];
    for (int i = 0; i < int'(SLOT_BYTES); i++) begin
      b[i] = mem[slot][i];
    end
  endfunction

  // Little-endian words: byte k of a word in bits [8k+7:8k].
  function word_t read_word(int slot, int word);
    word_t w;
    for (int k = 0; k < int'(WORD_BYTES); k++) begin
      w[8*k+:8] = mem[slot][word*WORD_BYTES+k];
    end
    return w;
  endfunction

  function void write_word(int slot, int word, word_t w);
    for (int k = 0; k < int'(WORD_BYTES); k++) begin
      mem[slot][word*WORD_BYTES+k] = w[8*k+:8];
    end
  endfunction

  function bit check_access(int port, int slot, int word, bit we, longint edge_no);
    if (slot >= int'(NUM_SLOTS) || word >= int'(SLOT_WORDS)) begin
      error($sformatf(
            "port %0d: %s slot %0d word %0d out of range", port, we ? "write" : "read", slot, word
            ));
      return 0;
    end
    if (!owned[slot]) begin
      error($sformatf(
            "port %0d: %s of slot %0d word %0d at edge %0d, which no job in flight owns",
            port,
            we ? "write" : "read",
            slot,
            word,
            edge_no
            ));
      return 0;
    end
    return 1;
  endfunction

endclass
