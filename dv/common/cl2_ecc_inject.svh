  // ECC BACK DOOR
  // Row (set, way) of a data array is row set*4 + way%4 of sub-bank way/4.
  // A tag row holds 16 entries of {valid, tag}, way w at bits w*(TAG_W+1).
  // Victim entry e is row e of the array-copy and L1-copy RAMs.
  // Generate indices must be constants, so each bank has its own accessors.
  for (genvar b = 0; b < 4; b++) begin : g_ecc_bank
    if (b < BANKS) begin : g_door
      function automatic bit [575:0] data_row(int set, int way);
        int row = set * 4 + way % 4;
        case (way / 4)
          0: return 576'(dut.g_bank[b].u_bank.u_data.g_subbank[0].u_ram.mem[row]);
          1: return 576'(dut.g_bank[b].u_bank.u_data.g_subbank[1].u_ram.mem[row]);
          2: return 576'(dut.g_bank[b].u_bank.u_data.g_subbank[2].u_ram.mem[row]);
          default: return 576'(dut.g_bank[b].u_bank.u_data.g_subbank[3].u_ram.mem[row]);
        endcase
      endfunction

      function automatic void flip(int set, int way, int bit_index);
        int row = set * 4 + way % 4;
        case (way / 4)
          0: dut.g_bank[b].u_bank.u_data.g_subbank[0].u_ram.mem[row][bit_index] ^= 1'b1;
          1: dut.g_bank[b].u_bank.u_data.g_subbank[1].u_ram.mem[row][bit_index] ^= 1'b1;
          2: dut.g_bank[b].u_bank.u_data.g_subbank[2].u_ram.mem[row][bit_index] ^= 1'b1;
          default: dut.g_bank[b].u_bank.u_data.g_subbank[3].u_ram.mem[row][bit_index] ^= 1'b1;
        endcase
      endfunction

      function automatic bit [639:0] tag_row(int set);
        return 640'(dut.g_bank[b].u_bank.u_pipe.u_rows.u_tag_ram.mem[set]);
      endfunction

      function automatic int victim_entry(bit [37:0] la);
        for (int e = 0; e < 8; e++) begin
          if (dut.g_bank[b].u_bank.u_victim.valid_q[e] && dut.g_bank[b].u_bank.u_victim.line_q[e] == la)
            return e;
        end
        return -1;
      endfunction

      function automatic bit victim_captured(int entry);
        return dut.g_bank[b].u_bank.u_victim.data_v_q[entry];
      endfunction

      function automatic bit victim_l1_copy(int entry);
        return dut.g_bank[b].u_bank.u_victim.newer_q[entry];
      endfunction

      function automatic void victim_flip(int entry, bit l1_copy, int bit_index);
        if (l1_copy) dut.g_bank[b].u_bank.u_victim.u_l1_copy.mem[entry][bit_index] ^= 1'b1;
        else dut.g_bank[b].u_bank.u_victim.u_array_copy.mem[entry][bit_index] ^= 1'b1;
      endfunction
    end else begin : g_door
      function automatic bit [575:0] data_row(int set, int way);
        return '0;
      endfunction

      function automatic void flip(int set, int way, int bit_index);
      endfunction

      function automatic bit [639:0] tag_row(int set);
        return '0;
      endfunction

      function automatic int victim_entry(bit [37:0] la);
        return -1;
      endfunction

      function automatic bit victim_captured(int entry);
        return 1'b0;
      endfunction

      function automatic bit victim_l1_copy(int entry);
        return 1'b0;
      endfunction

      function automatic void victim_flip(int entry, bit l1_copy, int bit_index);
      endfunction
    end
  end

  class cl2_ecc_backdoor extends cl2_ecc_pkg::cl2_ecc_access;
    virtual function bit [575:0] data_row(int bank, int set, int way);
      case (bank)
        0: return g_ecc_bank[0].g_door.data_row(set, way);
        1: return g_ecc_bank[1].g_door.data_row(set, way);
        2: return g_ecc_bank[2].g_door.data_row(set, way);
        default: return g_ecc_bank[3].g_door.data_row(set, way);
      endcase
    endfunction

    virtual function void flip(int bank, int set, int way, int bit_index);
      case (bank)
        0: g_ecc_bank[0].g_door.flip(set, way, bit_index);
        1: g_ecc_bank[1].g_door.flip(set, way, bit_index);
        2: g_ecc_bank[2].g_door.flip(set, way, bit_index);
        default: g_ecc_bank[3].g_door.flip(set, way, bit_index);
      endcase
    endfunction

    virtual function bit [639:0] tag_row(int bank, int set);
      case (bank)
        0: return g_ecc_bank[0].g_door.tag_row(set);
        1: return g_ecc_bank[1].g_door.tag_row(set);
        2: return g_ecc_bank[2].g_door.tag_row(set);
        default: return g_ecc_bank[3].g_door.tag_row(set);
      endcase
    endfunction

    virtual function int victim_entry(int bank, cl2_ref_pkg::line_t la);
      case (bank)
        0: return g_ecc_bank[0].g_door.victim_entry(la);
        1: return g_ecc_bank[1].g_door.victim_entry(la);
        2: return g_ecc_bank[2].g_door.victim_entry(la);
        default: return g_ecc_bank[3].g_door.victim_entry(la);
      endcase
    endfunction

    virtual function bit victim_captured(int bank, int entry);
      case (bank)
        0: return g_ecc_bank[0].g_door.victim_captured(entry);
        1: return g_ecc_bank[1].g_door.victim_captured(entry);
        2: return g_ecc_bank[2].g_door.victim_captured(entry);
        default: return g_ecc_bank[3].g_door.victim_captured(entry);
      endcase
    endfunction

    virtual function bit victim_l1_copy(int bank, int entry);
      case (bank)
        0: return g_ecc_bank[0].g_door.victim_l1_copy(entry);
        1: return g_ecc_bank[1].g_door.victim_l1_copy(entry);
        2: return g_ecc_bank[2].g_door.victim_l1_copy(entry);
        default: return g_ecc_bank[3].g_door.victim_l1_copy(entry);
      endcase
    endfunction

    virtual function void victim_flip(int bank, int entry, bit l1_copy, int bit_index);
      case (bank)
        0: g_ecc_bank[0].g_door.victim_flip(entry, l1_copy, bit_index);
        1: g_ecc_bank[1].g_door.victim_flip(entry, l1_copy, bit_index);
        2: g_ecc_bank[2].g_door.victim_flip(entry, l1_copy, bit_index);
        default: g_ecc_bank[3].g_door.victim_flip(entry, l1_copy, bit_index);
      endcase
    endfunction
  endclass
