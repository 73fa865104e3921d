// xor_page: one page of a stripe as the bench builds it: its die, frame, the image of every
// sector (data words, then the metadata at byte sector_bytes, the bytes past it zero), and
// how its metadata reaches the unit (the address record of the encode job, or the slot).
class xor_page;
  int unsigned die;
  int unsigned frame;
  bit          meta_in_slot;
  word_t       img          [PAGE_SECTORS] [XW];
  meta_t       meta         [PAGE_SECTORS];

  function new(int unsigned die_i, bit meta_in_slot_i);
    die = die_i;
    meta_in_slot = meta_in_slot_i;
    for (int unsigned s = 0; s < n_sectors; s++) begin
      meta[s] = rand_meta();
      for (int unsigned w = 0; w < n_xw; w++) begin
        img[s][w] = (w < DW) ? rand_word() : meta_word(meta[s], w);
      end
    end
  endfunction

  // The page image of a parity page made by the bench (the XOR of the given pages).
  static function xor_page xor_of(xor_page pages[$], int unsigned die_i);
    xor_page p;
    p = new(die_i, 0);
    for (int unsigned s = 0; s < n_sectors; s++) begin
      p.meta[s] = '0;
      for (int unsigned w = 0; w < n_xw; w++) p.img[s][w] = '0;
      foreach (pages[i]) begin
        p.meta[s] ^= pages[i].meta[s];
        for (int unsigned w = 0; w < n_xw; w++) p.img[s][w] ^= pages[i].img[s][w];
      end
    end
    return p;
  endfunction
endclass
