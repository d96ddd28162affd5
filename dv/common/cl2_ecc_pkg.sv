package cl2_ecc_pkg;

  import cl2_ref_pkg::*;

  localparam int ECC_ROW_W = 576;  // 512 data bits, then 8 check bits per word
  localparam int ECC_TAG_ROW_W = 640;  // 16 entries of {valid, tag}, widest geometry
  localparam int ECC_WAYS = 16;

  // BACK DOOR
  // Implemented next to the design, where the RAM models can be reached
  virtual class cl2_ecc_access;
    pure virtual function bit [ECC_ROW_W-1:0] data_row(int bank, int set, int way);
    pure virtual function void flip(int bank, int set, int way, int bit_index);
    pure virtual function bit [ECC_TAG_ROW_W-1:0] tag_row(int bank, int set);
    // Victim buffer: entry holding a line (-1 when none), whether its data
    // has been captured, whether the L1 copy RAM holds the current data, and
    // one stored bit of entry e in the array-copy or L1-copy RAM
    pure virtual function int victim_entry(int bank, line_t la);
    pure virtual function bit victim_captured(int bank, int entry);
    pure virtual function bit victim_l1_copy(int bank, int entry);
    pure virtual function void victim_flip(int bank, int entry, bit l1_copy, int bit_index);
  endclass

  // INJECTOR
  // Code position p of a word is data bit p below 64 and check bit p-64
  // from 64 to 71, as in the SECDED reference.
  class cl2_ecc_injector;
    cl2_ecc_access door;
    cl2_geometry geom;
    bit has_ecc;
    int tag_w;
    int flips;

    function new(cl2_ecc_access door, cl2_geometry geom, bit has_ecc);
      string problem;
      this.door = door;
      this.geom = geom;
      this.has_ecc = has_ecc;
      tag_w = CL2_LA_W - geom.bank_w - geom.set_w;
      problem = secded_ref_pkg::build();
      if (problem != "") $fatal(1, "SECDED reference: %s", problem);
    endfunction

    // Way of the line in its bank's tag RAM, -1 when absent, -2 when in two ways
    function int way_of(line_t la);
      bit [ECC_TAG_ROW_W-1:0] row = door.tag_row(geom.bank_of(la), geom.set_of(la));
      longint mask = (longint'(1) << tag_w) - 1;
      int found = -1;
      for (int way = 0; way < ECC_WAYS; way++) begin
        bit [63:0] entry = 64'(row >> (way * (tag_w + 1)));
        if (entry[tag_w] && (longint'(entry) & mask) == geom.tag_of(la)) found = (found >= 0) ? -2 : way;
      end
      return found;
    endfunction

    function bit way_valid(int bank, int set, int way);
      bit [ECC_TAG_ROW_W-1:0] row = door.tag_row(bank, set);
      return row[way*(tag_w+1)+tag_w];
    endfunction

    // Lowest way of a set that holds no line, -1 when all are valid
    function int free_way(int bank, int set);
      for (int way = 0; way < ECC_WAYS; way++) if (!way_valid(bank, set, way)) return way;
      return -1;
    endfunction

    function int valid_lines(int bank, int set);
      int count = 0;
      for (int way = 0; way < ECC_WAYS; way++) count += way_valid(bank, set, way);
      return count;
    endfunction

    function bit [ECC_ROW_W-1:0] row(line_t la, int way);
      return door.data_row(geom.bank_of(la), geom.set_of(la), way);
    endfunction

    static function int bit_index(int word, int position);
      return (position < 64) ? 64 * word + position : CL2_LINE_W + 8 * word + position - 64;
    endfunction

    function void flip(line_t la, int way, int word, int position);
      door.flip(geom.bank_of(la), geom.set_of(la), way, bit_index(word, position));
      flips++;
    endfunction

    static function bit [7:0] syndrome_of(int positions[$]);
      bit [7:0] syndrome = 0;
      foreach (positions[i]) syndrome ^= secded_ref_pkg::column[positions[i]];
      return syndrome;
    endfunction

    // Syndrome of a stored word, 0 when it is a codeword
    function bit [7:0] stored_syndrome(line_t la, int way, int word);
      bit [ECC_ROW_W-1:0] value = row(la, way);
      return secded_ref_pkg::check_of(value[64*word+:64]) ^ value[CL2_LINE_W+8*word+:8];
    endfunction

    // Data as the array passes it on, uncorrectable words as read
    function line_data_t stored_data(line_t la, int way);
      bit [ECC_ROW_W-1:0] value = row(la, way);
      return value[CL2_LINE_W-1:0];
    endfunction

    function bit [ECC_ROW_W-1:0] snapshot(line_t la, int way);
      return row(la, way);
    endfunction

    // VICTIM BUFFER
    // A victim RAM row has the data array's layout. Positions are flipped in
    // the RAM that holds the entry's current data, which is the L1 copy once
    // an L1 has returned data for the line. Flip only after the entry's data
    // is captured and before its memory write starts, for example while AW
    // is held off.
    function int victim_of(line_t la);
      return door.victim_entry(geom.bank_of(la), la);
    endfunction

    function bit victim_captured(int bank, int entry);
      return door.victim_captured(bank, entry);
    endfunction

    function void flip_victim_word(int bank, int entry, int word, int positions[$]);
      bit l1_copy = door.victim_l1_copy(bank, entry);
      foreach (positions[i]) door.victim_flip(bank, entry, l1_copy, bit_index(word, positions[i]));
      flips += positions.size();
    endfunction
  endclass

endpackage
