  // VICTIM RAM BACK DOOR
  // Entry e of a bank's victim buffer is row e of its array copy and of its
  // L1 copy. Generate indices must be constants, so each bank has its own
  // accessors.
  for (genvar b = 0; b < 4; b++) begin : g_victim_bank
    if (b < BANKS) begin : g_door
      function automatic bit [575:0] row(int copy, int entry);
        if (copy == 0) return 576'(dut.g_bank[b].u_bank.u_victim.u_array_copy.mem[entry]);
        return 576'(dut.g_bank[b].u_bank.u_victim.u_l1_copy.mem[entry]);
      endfunction

      function automatic void flip(int copy, int entry, int bit_index);
        if (copy == 0) dut.g_bank[b].u_bank.u_victim.u_array_copy.mem[entry][bit_index] ^= 1'b1;
        else dut.g_bank[b].u_bank.u_victim.u_l1_copy.mem[entry][bit_index] ^= 1'b1;
      endfunction

      function automatic bit holds(longint unsigned la, bit claim);
        for (int entry = 0; entry < 8; entry++)
          if (dut.g_bank[b].u_bank.u_victim.valid_q[entry] && dut.g_bank[b].u_bank.u_victim.claim_q[entry] == claim &&
              longint'(dut.g_bank[b].u_bank.u_victim.line_q[entry]) == la)
            return 1;
        return 0;
      endfunction
    end else begin : g_door
      function automatic bit [575:0] row(int copy, int entry);
        return '0;
      endfunction

      function automatic void flip(int copy, int entry, int bit_index);
      endfunction

      function automatic bit holds(longint unsigned la, bit claim);
        return 0;
      endfunction
    end
  end

  class cl2_victim_backdoor extends cl2_top_tests_pkg::cl2_victim_ram;
    virtual function bit [575:0] row(int bank, int copy, int entry);
      case (bank)
        0: return g_victim_bank[0].g_door.row(copy, entry);
        1: return g_victim_bank[1].g_door.row(copy, entry);
        2: return g_victim_bank[2].g_door.row(copy, entry);
        default: return g_victim_bank[3].g_door.row(copy, entry);
      endcase
    endfunction

    virtual function void flip(int bank, int copy, int entry, int bit_index);
      case (bank)
        0: g_victim_bank[0].g_door.flip(copy, entry, bit_index);
        1: g_victim_bank[1].g_door.flip(copy, entry, bit_index);
        2: g_victim_bank[2].g_door.flip(copy, entry, bit_index);
        default: g_victim_bank[3].g_door.flip(copy, entry, bit_index);
      endcase
    endfunction

    function bit holds(int bank, longint unsigned la, bit claim);
      case (bank)
        0: return g_victim_bank[0].g_door.holds(la, claim);
        1: return g_victim_bank[1].g_door.holds(la, claim);
        2: return g_victim_bank[2].g_door.holds(la, claim);
        default: return g_victim_bank[3].g_door.holds(la, claim);
      endcase
    endfunction

    virtual function bit writes(int bank, longint unsigned la);
      return holds(bank, la, 0);
    endfunction

    virtual function bit claimed(int bank, longint unsigned la);
      return holds(bank, la, 1);
    endfunction
  endclass
