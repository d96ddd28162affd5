package cl2_axi_pkg;

  import cl2_ref_pkg::*;

  // One fill read, from AR to the last R beat
  class cl2_axi_read;
    bit [5:0] id;
    line_t line;
    bit half;
    line_data_t data;
    bit [1:0] resp[2];
    longint due;
    int beat;
    longint arvalid_cycle;
    longint ar_cycle;
    longint first_r_cycle = -1;
    longint last_r_cycle = -1;
    bit error_reported;
  endclass

  // One line write, from AW to B
  class cl2_axi_write;
    bit [5:0] id;
    line_t line;
    bit addressed;
    int beats;
    line_data_t data;
    bit [1:0] resp;
    longint due;
  endclass

  // AXI4 MEMORY
  // Slave model of one memory port. Memory contents live in the reference
  // model: a fill returns its current value, a writeback updates it.
  class cl2_axi_memory;
    virtual cl2_axi_if vif;
    int port;
    bit serves_banks;
    cl2_ref_model model;
    longint cycle;

    // KNOBS
    int min_latency = 2;
    int max_latency = 86;
    int ar_ready_pct = 100;
    int aw_ready_pct = 100;
    int w_ready_pct = 100;
    int r_gap_pct = 0;  // chance of an idle cycle before each R beat after the first
    int fill_error_pct = 0;
    int beat1_error_only = 0;  // errors only on the second beat
    int write_error_pct = 0;
    int exokay_pct = 3;

    // STATE
    cl2_axi_read reads[$];
    cl2_axi_read current;
    cl2_axi_write writes[$];  // AW accepted, data incomplete
    cl2_axi_write responses[$];
    cl2_axi_write b_current;
    bit read_ids[int];
    bit write_ids[int];
    longint arvalid_since = -1;
    bit [43:0] ar_addr_held;
    bit ar_holding;

    // LOG
    cl2_axi_read completed[$];
    int fills;
    int writes_done;
    int fill_errors_injected;
    int write_errors_injected;
    line_t error_lines[$];
    int max_reads_in_flight;

    function new(virtual cl2_axi_if vif, int port, bit serves_banks, cl2_ref_model model);
      this.vif = vif;
      this.port = port;
      this.serves_banks = serves_banks;
      this.model = model;
    endfunction

    function bit chance(int pct);
      return $urandom_range(99) < pct;
    endfunction

    function void reset();
      reads.delete();
      current = null;
      writes.delete();
      responses.delete();
      b_current = null;
      read_ids.delete();
      write_ids.delete();
      arvalid_since = -1;
      ar_holding = 0;
      vif.arready = 0;
      vif.awready = 0;
      vif.wready = 0;
      vif.rvalid = 0;
      vif.bvalid = 0;
    endfunction

    function bit idle();
      return reads.size() == 0 && current == null && writes.size() == 0 &&
          responses.size() == 0 && b_current == null;
    endfunction

    // DRIVE (before the clock edge)
    function void drive(longint now);
      cycle = now;
      vif.arready = chance(ar_ready_pct);
      vif.awready = chance(aw_ready_pct);
      vif.wready = chance(w_ready_pct);

      // Read data, one burst at a time, bursts out of order across IDs
      if (current == null && reads.size() > 0) begin
        int ready[$];
        foreach (reads[i]) if (reads[i].due <= cycle) ready.push_back(i);
        if (ready.size() > 0) begin
          int pick = ready[$urandom_range(ready.size() - 1)];
          current = reads[pick];
          reads.delete(pick);
        end
      end
      vif.rvalid = 0;
      if (current != null && !(current.beat == 1 && chance(r_gap_pct))) begin
        bit half = current.half ^ current.beat[0];
        vif.rvalid = 1;
        vif.rid = current.id;
        vif.rdata = current.data[half*256+:256];
        // A beat with an error carries wrong data, so a design that ignores
        // the error status is caught by the data check as well.
        if (current.resp[current.beat][1]) vif.rdata = ~vif.rdata;
        vif.rresp = current.resp[current.beat];
        vif.rlast = (current.beat == 1);
      end

      // Write responses
      if (b_current == null && responses.size() > 0 && responses[0].due <= cycle) b_current = responses.pop_front();
      vif.bvalid = (b_current != null);
      if (b_current != null) begin
        vif.bid = b_current.id;
        vif.bresp = b_current.resp;
      end
    endfunction

    function void check(bit condition, string message);
      if (!condition) model.error($sformatf("AXI port %0d: %s", port, message));
    endfunction

    function void accept_read();
      cl2_axi_read read = new();
      line_t la = line_t'(vif.araddr >> 6);
      check(serves_banks, "AR on a port that serves no bank");
      check(vif.araddr[4:0] == 0, $sformatf("ARADDR %h not beat aligned", vif.araddr));
      check(vif.arlen == 1 && vif.arsize == 5 && vif.arburst == 2'b10,
            $sformatf("AR len %0d size %0d burst %0d", vif.arlen, vif.arsize, vif.arburst));
      check(vif.arcache == 4'b0011 && vif.arprot == 0, "ARCACHE/ARPROT");
      check(model.geom.port_of(la) == port, $sformatf("AR for %h of bank %0d", la, model.geom.bank_of(la)));
      check(!read_ids.exists(int'(vif.arid)), $sformatf("ARID %0d reused before its last R beat", vif.arid));
      read_ids[int'(vif.arid)] = 1;
      read.id = vif.arid;
      read.line = la;
      read.half = vif.araddr[5];
      read.data = model.mem_read(la);
      // EXOKAY must be taken as OKAY
      read.resp[0] = chance(exokay_pct) ? 2'b01 : 2'b00;
      read.resp[1] = chance(exokay_pct) ? 2'b01 : 2'b00;
      if (chance(fill_error_pct)) begin
        bit [1:0] code = chance(50) ? 2'b10 : 2'b11;
        fill_errors_injected++;
        error_lines.push_back(la);
        case (beat1_error_only ? 1 : $urandom_range(2))
          0: read.resp[0] = code;
          1: read.resp[1] = code;
          default: begin
            read.resp[0] = code;
            read.resp[1] = code;
          end
        endcase
      end
      read.due = cycle + $urandom_range(max_latency, min_latency);
      read.arvalid_cycle = arvalid_since;
      read.ar_cycle = cycle;
      reads.push_back(read);
      fills++;
      if (reads.size() + (current != null) > max_reads_in_flight)
        max_reads_in_flight = reads.size() + (current != null);
    endfunction

    function void finish_write(cl2_axi_write write);
      model.mem_write(write.line, write.data);
      write.resp = 2'b00;
      if (chance(write_error_pct)) begin
        write.resp = chance(50) ? 2'b10 : 2'b11;
        write_errors_injected++;
        error_lines.push_back(write.line);
      end
      write.due = cycle + $urandom_range(max_latency, min_latency);
      responses.push_back(write);
      writes_done++;
    endfunction

    function void take_beat(line_data_t beat_data, bit last);
      cl2_axi_write write = writes[0];
      write.data[write.beats*256+:256] = beat_data[255:0];
      check(last == (write.beats == 1), $sformatf("WLAST %0d on beat %0d", last, write.beats));
      write.beats++;
      if (write.beats == 2) begin
        void'(writes.pop_front());
        finish_write(write);
      end
    endfunction

    // SAMPLE (just before the clock edge)
    function void sample(bit in_reset);
      if (in_reset) return;
      if (!serves_banks) begin
        check(!vif.arvalid && !vif.awvalid && !vif.wvalid, "idle port drives a valid");
        check(vif.rready && vif.bready, "idle port drops RREADY or BREADY");
        return;
      end

      // B ahead of AR, so a B and an AR for its line in one cycle count as ordered
      if (vif.bvalid) begin
        check(vif.bready, "BREADY low");
        if (vif.bready) begin
          model.mem_write_response(b_current.line);
          write_ids.delete(int'(b_current.id));
          b_current = null;
        end
      end

      // AR
      if (vif.arvalid) begin
        if (ar_holding) check(vif.araddr == ar_addr_held, "ARADDR changed while waiting for ARREADY");
        if (arvalid_since < 0) arvalid_since = cycle;
        ar_holding = !vif.arready;
        ar_addr_held = vif.araddr;
        if (vif.arready) begin
          accept_read();
          arvalid_since = -1;
        end
      end else check(!ar_holding, "ARVALID dropped before ARREADY");

      // AW
      if (vif.awvalid && vif.awready) begin
        cl2_axi_write write = new();
        line_t la = line_t'(vif.awaddr >> 6);
        check(vif.awaddr[5:0] == 0, $sformatf("AWADDR %h not line aligned", vif.awaddr));
        check(vif.awlen == 1 && vif.awsize == 5 && vif.awburst == 2'b01,
              $sformatf("AW len %0d size %0d burst %0d", vif.awlen, vif.awsize, vif.awburst));
        check(vif.awcache == 4'b0011 && vif.awprot == 0, "AWCACHE/AWPROT");
        check(model.geom.port_of(la) == port, $sformatf("AW for %h of bank %0d", la, model.geom.bank_of(la)));
        check(!write_ids.exists(int'(vif.awid)), $sformatf("AWID %0d reused before its B", vif.awid));
        write_ids[int'(vif.awid)] = 1;
        write.id = vif.awid;
        write.line = la;
        model.mem_write_address(la);
        writes.push_back(write);
      end

      // W
      if (vif.wvalid && vif.wready) begin
        check(vif.wstrb == '1, "WSTRB not all ones");
        if (writes.size() > 0) take_beat(line_data_t'(vif.wdata), vif.wlast);
        else check(0, "W beat before the AW of its write was accepted");
      end

      // R
      if (vif.rvalid) begin
        check(vif.rready, "RREADY low");
        if (vif.rready) begin
          if (current.beat == 0) current.first_r_cycle = cycle;
          if (vif.rresp[1] && !current.error_reported) begin
            model.fill_error(current.line);
            current.error_reported = 1;
          end
          current.beat++;
          if (current.beat == 2) begin
            read_ids.delete(int'(current.id));
            current.last_r_cycle = cycle;
            completed.push_back(current);
            current = null;
          end
        end
      end

    endfunction
  endclass

endpackage
