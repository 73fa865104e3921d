// codec_vec_reader: reads one vector file written by dv/codec/gen_codec_vectors.py
// (dv/tests/cases/codec_<config>_t<t>.hex) into encode and decode vectors. Any format
// error, a missing file or a file for another configuration is fatal: a check that cannot
// run fails.
class codec_vec_reader;

  string    path;
  int       t;
  int       n_bits;
  int       parity_bits;
  int       cw_bytes;
  int       erased_thresh;
  int       num_bases;
  int       num_vectors;
  bytes_t   bases         [$];
  codec_vec enc_vecs      [$];
  codec_vec dec_vecs      [$];

  function new(string path);
    this.path = path;
    erased_thresh = -1;
  endfunction

  local function void fail(string msg);
    $fatal(1, "codec_vec_reader: %s: %s", path, msg);
  endfunction

  local static function void split(string line, ref string toks[$]);
    int start;
    toks.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      byte c;
      c = (i < line.len()) ? line.getc(i) : 8'h20;
      if (c == 8'h20 || c == 8'h0a || c == 8'h0d || c == 8'h09) begin
        if (start >= 0) begin
          toks.push_back(line.substr(start, i - 1));
        end
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  local static function int hex_digit(byte c);
    int v;
    v = int'(c);
    if (v >= "0" && v <= "9") return v - "0";
    if (v >= "a" && v <= "f") return v - "a" + 10;
    if (v >= "A" && v <= "F") return v - "A" + 10;
    return -1;
  endfunction

  local function void parse_hex(string s, ref bytes_t b);
    if (s.len() % 2 != 0) fail("odd hex string length");
    b = new[s.len() / 2];
    for (int i = 0; i < s.len() / 2; i++) begin
      int hi;
      int lo;
      hi = hex_digit(s.getc(2 * i));
      lo = hex_digit(s.getc(2 * i + 1));
      if (hi < 0 || lo < 0) fail("bad hex digit");
      b[i] = byte'(16 * hi + lo);
    end
  endfunction

  local function sec_status_e parse_status(string s);
    case (s)
      "CLEAN":     return SEC_CLEAN;
      "CORRECTED": return SEC_CORRECTED;
      "UNCORR":    return SEC_UNCORR;
      "ERASED":    return SEC_ERASED;
      "CRC_ERR":   return SEC_CRC_ERR;
      default:     fail({"unknown status ", s});
    endcase
    return SEC_UNCORR;
  endfunction

  // Flip the listed codeword bit indices (byte i/8, bit 7 - i%8).
  local function void flip_bits(ref bytes_t b, string toks[$]);
    int k;
    k = toks[1].atoi();
    if (toks.size() != k + 2) fail({"position count mismatch in ", toks[0]});
    for (int j = 0; j < k; j++) begin
      int p;
      p = toks[j+2].atoi();
      if (p < 0 || p >= n_bits) fail("bit position out of range");
      b[p/8][7-p%8] = !b[p/8][7-p%8];
    end
  endfunction

  function void load();
    int fd;
    string line;
    string toks[$];
    codec_vec v;
    bit done;
    fd = $fopen(path, "r");
    if (fd == 0) fail("cannot open vector file");
    done = 0;
    v = null;
    while (!done) begin
      int got;
      got = $fgets(line, fd);
      if (got <= 0) break;
      split(line, toks);
      if (toks.size() == 0 || toks[0].getc(0) == "#") continue;
      case (toks[0])
        "cfg": if (toks[1] != CFG_NAME) fail({"file is for configuration ", toks[1]});
        "t": t = toks[1].atoi();
        "n": n_bits = toks[1].atoi();
        "parity_bits": parity_bits = toks[1].atoi();
        "cw_bytes": begin
          cw_bytes = toks[1].atoi();
          if (cw_bytes != int'(codeword_bytes(CFG, t))) fail("codeword size differs from spec");
          if (n_bits != int'(codeword_bits(CFG, t))) fail("codeword bits differ from spec");
        end
        "erased_thresh": erased_thresh = toks[1].atoi();
        "bases": num_bases = toks[1].atoi();
        "vectors": num_vectors = toks[1].atoi();
        "base": begin
          bytes_t   b;
          codec_vec e;
          parse_hex(toks[2], b);
          if (b.size() != cw_bytes) fail("base codeword size");
          bases.push_back(b);
          e = new();
          e.cfg_name = CFG_NAME;
          e.t = t;
          e.idx = toks[1].atoi();
          e.cls = "encode";
          e.is_enc = 1;
          e.base = e.idx;
          e.cw_bytes = cw_bytes;
          e.exp_status = SEC_DONE;
          e.cw = b;
          enc_vecs.push_back(e);
        end
        "crcbase": begin
          bytes_t b;
          parse_hex(toks[2], b);
          if (b.size() != cw_bytes) fail("base codeword size");
          if (toks[1].atoi() != bases.size()) fail("base index out of order");
          bases.push_back(b);
        end
        "vec": begin
          v = new();
          v.cfg_name = CFG_NAME;
          v.t = t;
          v.idx = toks[1].atoi();
          v.cls = toks[2];
          v.is_enc = 0;
          v.base = toks[3].atoi();
          v.cw_bytes = cw_bytes;
          v.nerr = toks[5].atoi();
          v.zeros = toks[6].atoi();
          v.exp_status = parse_status(toks[7]);
          v.exp_count = toks[8].atoi();
          if (v.base >= 0) begin
            if (v.base >= bases.size()) fail("vector refers to a missing base");
            v.cw = bases[v.base];
          end else begin
            v.cw = new[cw_bytes];
            foreach (v.cw[i]) v.cw[i] = 8'hff;
          end
          v.cw[cw_bytes-1] |= byte'(toks[4].atohex());
        end
        "err": begin
          if (v == null) fail("err line without vec");
          flip_bits(v.cw, toks);
          if (v.count_zeros() != v.zeros) fail("zero count of the received word differs");
        end
        "fix": begin
          if (v == null) fail("fix line without vec");
          v.exp = v.cw;
          flip_bits(v.exp, toks);
          dec_vecs.push_back(v);
          v = null;
        end
        "end": done = 1;
        default: fail({"unknown record ", toks[0]});
      endcase
    end
    $fclose(fd);
    if (!done) fail("missing end record");
    if (erased_thresh < 0) fail("missing erased_thresh");
    if (bases.size() != num_bases || dec_vecs.size() != num_vectors) fail("record count");
  endfunction

endclass
