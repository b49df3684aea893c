// Host driver, completion monitor and scoreboard

package mw_tb_host_pkg;

  import mw_pkg::*;
  import mw_tb_pkg::*;

  // Register port driver. Everything is driven and sampled at the falling edge,
  // where the flop outputs of the block are stable for the next rising edge.
  class axil_master;
    virtual tb_host_if vif;
    bit busy;
    bit held;  // taken by a test that drives the port itself
    longint unsigned waiting[int unsigned];  // by ticket, the cycle each waiter last looked
    longint unsigned since[int unsigned];  // by ticket, the cycle each waiter came
    int unsigned next_ticket;
    time released_at;
    bit strict_order;

    // Handshake in progress, kept here so that it can be finished for a killed thread
    typedef enum {
      AccessNone,
      AccessWrite,
      AccessRead
    } access_e;
    access_e access;
    logic [11:0] access_addr;
    bit addr_pending;
    bit data_pending;
    bit addr_done;
    bit data_done;
    bit answer_done;
    logic [31:0] answer_data;
    logic [1:0] answer_resp;

    // Last sign of life of the thread holding the port, and the last two falling edges
    longint seen_at;
    longint previous_edge = -1;
    longint current_edge = -1;

    // Longest wait of one thread while another goes on with back-to-back accesses
    localparam longint unsigned HoldCycles = 1000;

    function new(virtual tb_host_if vif);
      this.vif = vif;
      strict_order = $test$plusargs("REG_STRICT_ORDER");
      if (strict_order) $display("[0] register port serves every access in order of arrival");
    endfunction

    // Oldest ticket still waiting. A waiter looks every cycle, so one whose
    // thread was stopped drops out after two quiet cycles.
    function automatic int unsigned first_waiting(output bit found);
      int unsigned stale[$];
      int unsigned first = 0;
      found = 0;
      foreach (waiting[t]) begin
        if (waiting[t] + 2 < cycle) stale.push_back(t);
        else if (!found) begin
          first = t;
          found = 1;
        end
      end
      foreach (stale[i]) begin
        waiting.delete(stale[i]);
        since.delete(stale[i]);
      end
      return first;
    endfunction

    function automatic void take();
      busy = 1;
      held = 0;
      seen_at = $time;
      access = AccessNone;
    endfunction

    // Take the port at once, for a test that drives the port itself
    function automatic void hold();
      busy = 1;
      held = 1;
    endfunction

    // Let a thread go on at once with its next access, so that a sequence such
    // as disable, write protected registers and enable is never split. Once a
    // waiter has waited HoldCycles, the port goes to waiters in order of
    // arrival, so a polling loop cannot starve the doorbells. +REG_STRICT_ORDER
    // serves every access in order of arrival, without that grace.
    task automatic lock();
      int unsigned ticket;
      bit found;
      int unsigned first = first_waiting(found);
      if (!busy && (!found || (!strict_order && $time == released_at && cycle - since[first] < HoldCycles))) begin
        take();
        return;
      end
      ticket = next_ticket++;
      since[ticket] = cycle;
      forever begin
        waiting[ticket] = cycle;
        if (!busy && first_waiting(found) == ticket) break;
        @(negedge vif.clk);
      end
      waiting.delete(ticket);
      since.delete(ticket);
      take();
    endtask

    function automatic void idle();
      vif.axil_req = '0;
    endfunction

    function automatic void release_port();
      access = AccessNone;
      busy = 0;
      released_at = $time;
    endfunction

    // Sample the answers at a falling edge, for the handshakes of the next rising edge
    function automatic void sample();
      seen_at = $time;
      if (access == AccessWrite) begin
        addr_done = addr_pending && vif.axil_rsp.aw_ready;
        data_done = data_pending && vif.axil_rsp.w_ready;
        answer_done = vif.axil_rsp.b_valid;
        answer_resp = vif.axil_rsp.b_resp;
      end else begin
        addr_done = addr_pending && vif.axil_rsp.ar_ready;
        answer_done = vif.axil_rsp.r_valid;
        answer_data = vif.axil_rsp.r_data;
        answer_resp = vif.axil_rsp.r_resp;
      end
    endfunction

    // Drop what the last rising edge took, at the falling edge after it. Returns
    // 1 once the access has ended.
    function automatic bit step();
      if (!vif.rst_n) begin
        idle();
        answer_resp = 2'b11;
        answer_data = '0;
        return 1;
      end
      if (access == AccessWrite) begin
        if (addr_done) begin
          addr_pending = 0;
          vif.axil_req.aw_valid = 1'b0;
        end
        if (data_done) begin
          data_pending = 0;
          vif.axil_req.w_valid = 1'b0;
        end
        if (answer_done) begin
          if (addr_pending || data_pending)
            tb_error($sformatf("AXI-Lite B before the write of %h was accepted", access_addr));
          vif.axil_req.b_ready = 1'b0;
          return 1;
        end
      end else begin
        if (addr_done) begin
          addr_pending = 0;
          vif.axil_req.ar_valid = 1'b0;
        end
        if (answer_done) begin
          if (addr_pending) tb_error($sformatf("AXI-Lite R before the read of %h was accepted", access_addr));
          vif.axil_req.r_ready = 1'b0;
          return 1;
        end
      end
      return 0;
    endfunction

    // Note a falling edge, and return 1 while a thread holds the port through
    // lock(), the only case in which recover() can act 1 ps later. Every extra
    // time step samples the assertion inputs again, so it is left out otherwise.
    function automatic bit falling_edge();
      previous_edge = current_edge;
      current_edge = $time;
      return busy && !held;
    endfunction

    // Finish the access of a thread that a test killed while it held the port.
    // This runs 1 ps after a falling edge. A live holder has taken the port or
    // sampled an answer after the falling edge before, so a holder that did
    // neither was killed, and the step that it missed at this edge is made here,
    // still ahead of the next rising edge. The port is freed only once the
    // handshake has ended, or the block would see a request held for a second
    // transfer or an answer that is never taken.
    function automatic void recover();
      longint seen = seen_at;
      if (!busy || held || seen > previous_edge) return;
      if (access != AccessNone && !step()) begin
        sample();
        seen_at = seen;
        return;
      end
      release_port();
    endfunction

    task automatic write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp, input bit locked = 0);
      if (!locked) begin
        lock();
        @(negedge vif.clk);
      end
      access = AccessWrite;
      access_addr = addr;
      addr_pending = 1;
      data_pending = 1;
      vif.axil_req.aw_addr = addr;
      vif.axil_req.aw_prot = '0;
      vif.axil_req.aw_valid = 1'b1;
      vif.axil_req.w_data = data;
      vif.axil_req.w_strb = 4'hf;
      vif.axil_req.w_valid = 1'b1;
      vif.axil_req.b_ready = 1'b1;
      forever begin
        sample();
        @(negedge vif.clk);
        if (step()) break;
      end
      resp = answer_resp;
      release_port();
    endtask

    task automatic read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                        input bit locked = 0);
      if (!locked) begin
        lock();
        @(negedge vif.clk);
      end
      access = AccessRead;
      access_addr = addr;
      addr_pending = 1;
      vif.axil_req.ar_addr = addr;
      vif.axil_req.ar_prot = '0;
      vif.axil_req.ar_valid = 1'b1;
      vif.axil_req.r_ready = 1'b1;
      forever begin
        sample();
        @(negedge vif.clk);
        if (step()) break;
      end
      data = answer_data;
      resp = answer_resp;
      release_port();
    endtask

    // Register access that must succeed
    task automatic wr(logic [11:0] addr, logic [31:0] data);
      logic [1:0] resp;
      write(addr, data, resp);
      if (resp != 2'b00 && vif.rst_n) tb_error($sformatf("register write %h <= %h got response %0d", addr, data, resp));
    endtask

    task automatic rd(logic [11:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read(addr, data, resp);
      if (resp != 2'b00 && vif.rst_n) tb_error($sformatf("register read %h got response %0d", addr, resp));
    endtask
  endclass

  // One host command and its outcome
  class host_cmd;
    int unsigned     id;
    opcode_e         opcode;
    logic [7:0]      raw_opcode = 8'h00;
    int unsigned     part;
    int unsigned     lba;
    int unsigned     units;
    longint unsigned buffer;
    int unsigned     hint;
    int unsigned     gen;
    int              expect_status = -1;
    int unsigned     map_idx;
    int unsigned     sq_slot;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;
    int unsigned     status;
    bit              done;
    bit              model_tracked;
    bit              untracked;  // checked by the test itself, never by the model
    longint          journal_keys[$];
    int unsigned     fetch_index;
  endclass

  // One WRITE or TRIM of a map index, kept for the checks after a cut
  typedef struct {
    host_cmd     cmd;
    int unsigned gen;
  } shadow_op_t;

  // Ring driver and scoreboard
  class host;
    localparam int unsigned BufferGranules = 512;
    localparam int unsigned BufferGranuleUnits = 256;
    localparam longint unsigned BufferGranuleBytes = 64'h10_0000;

    axil_master regs;
    virtual tb_host_if vif;

    int unsigned sq_tail;
    int unsigned sq_head;
    int unsigned cq_head;
    bit          phase;
    bit          consume = 1;
    bit          running;
    int unsigned next_id = 1;
    int unsigned next_gen = 1;
    int unsigned next_granule;
    int unsigned in_flight;
    int unsigned max_in_flight;
    host_cmd     by_cid[int unsigned];
    host_cmd     pending[$];  // in submission order
    host_cmd     finished[$];
    int unsigned completions;
    int unsigned status_seen[int unsigned];
    longint unsigned write_life_max[2];  // longest WRITE from submission to completion, per partition

    // partition facts the tests need
    int unsigned part_map_base[2];
    int unsigned part_capacity[2];
    bit          part_enabled[2];
    bit          part_seq[2];
    int unsigned part_wptr[2];

    // Every WRITE and TRIM per map index in command order, and the first
    // command id that no completed FLUSH covers
    shadow_op_t  shadow[int unsigned][$];
    int unsigned flushed_below;
    host_cmd     recovered;

    function new(axil_master regs, virtual tb_host_if vif);
      this.regs = regs;
      this.vif = vif;
    endfunction

    // Forget everything after a reset of the block
    function automatic void reset_state();
      sq_tail = 0;
      sq_head = 0;
      cq_head = 0;
      phase = 1;
      in_flight = 0;
      by_cid.delete();
      pending.delete();
      finished.delete();
    endfunction

    // Command in flight whose buffer meets the given range, null if none. Only
    // READ and WRITE commands that pass decode touch their buffers.
    function automatic host_cmd buffer_user(longint unsigned base, int unsigned units);
      foreach (pending[i]) begin
        host_cmd o = pending[i];
        if (!(o.opcode inside {OpcWrite, OpcRead}) || o.expect_status > 0 || o.raw_opcode != 0) continue;
        if (base < o.buffer + 64'd4096 * o.units && o.buffer < base + 64'd4096 * units) return o;
      end
      return null;
    endfunction

    // Place each buffer after the last one in 1 MiB granules, wrap at the end of
    // the region and step over buffers still in flight. A command can stay in
    // flight while hundreds of later ones complete, and a WRITE above 256 units
    // spans several granules.
    function automatic longint unsigned place_buffer(int unsigned units);
      int unsigned granules = (units + BufferGranuleUnits - 1) / BufferGranuleUnits;
      longint unsigned base;
      if (granules == 0) granules = 1;
      if (granules > BufferGranules) granules = BufferGranules;
      for (int unsigned step = 0; step < BufferGranules; step++) begin
        if (next_granule + granules > BufferGranules) next_granule = 0;
        base = BufferBase + longint'(next_granule) * BufferGranuleBytes;
        next_granule++;
        if (buffer_user(base, units) == null) break;
      end
      next_granule += granules - 1;
      return base;
    endfunction

    // Stop on a buffer that meets one still in flight, since the block reads or
    // writes a buffer until its command completes
    function automatic void check_buffer(host_cmd c);
      host_cmd other;
      if (!(c.opcode inside {OpcWrite, OpcRead}) || c.expect_status > 0 || c.raw_opcode != 0) return;
      other = buffer_user(c.buffer, c.units);
      if (other != null)
        tb_error($sformatf("command %0d buffer %h (%0d units) meets the buffer %h (%0d units) of command %0d in flight",
                           c.id, c.buffer, c.units, other.buffer, other.units, other.id));
    endfunction

    function automatic bit ring_full();
      return ((sq_tail + 1) % RingEntries) == sq_head;
    endfunction

    // Build and queue a descriptor; waits while the ring is full
    task automatic submit(host_cmd c);
      sq_entry_t d;
      logic [255:0] image;
      logic [1:0] resp;
      while (ring_full() || (max_in_flight != 0 && in_flight >= max_in_flight)) begin
        logic [31:0] head;
        repeat (32) @(negedge vif.clk);
        regs.rd(RegSqHead, head);
        if (vif.rst_n) sq_head = head % RingEntries;
      end
      c.id = next_id++;
      if (c.buffer == 0) c.buffer = (c.opcode inside {OpcWrite, OpcRead}) ? place_buffer(c.units) : BufferBase;
      check_buffer(c);
      c.map_idx = part_map_base[c.part] + c.lba;
      c.sq_slot = sq_tail;
      c.submit_cycle = cycle;
      d = '0;
      d.opcode = c.raw_opcode != 0 ? c.raw_opcode : 8'(c.opcode);
      d.part = c.part[0];
      d.hint = c.hint[1:0];
      d.cid = 16'(c.id);
      d.lba = c.lba;
      d.units = c.units;
      d.buf_addr = c.buffer;

      // prepare data and tell the model, only for commands that pass decode
      c.model_tracked = c.expect_status <= 0 && c.raw_opcode == 0 && !c.untracked;
      if (c.untracked && c.opcode == OpcRead)
        for (int unsigned u = 0; u < c.units; u++)
          tb_dram_fill64(c.buffer + 4096 * u, 4096, 64'hdead_0bad_0000_0000 | longint'(c.id));
      if (c.model_tracked) begin
        case (c.opcode)
          OpcWrite: begin
            c.gen = next_gen++;
            for (int unsigned u = 0; u < c.units; u++)
              tb_dram_fill64(c.buffer + 4096 * u, 4096, mdl_sig(int'(c.map_idx + u), int'(c.gen)));
            mdl_write_begin(int'(c.id), int'(c.map_idx), int'(c.units), int'(c.gen));
          end
          OpcRead: begin
            for (int unsigned u = 0; u < c.units; u++)
              tb_dram_fill64(c.buffer + 4096 * u, 4096, 64'hdead_0bad_0000_0000 | longint'(c.id));
            mdl_read_begin(int'(c.id), int'(c.map_idx), int'(c.units));
          end
          OpcTrim: mdl_trim_begin(int'(c.id), int'(c.map_idx), int'(c.units));
          default: ;
        endcase
        shadow_note(c);
      end

      image = 256'(d);
      for (int w = 0; w < 8; w++) tb_dram_wr32(SqBase + SqEntryBytes * sq_tail + 4 * w, image[32*w+:32]);
      by_cid[c.id & 16'hffff] = c;
      if (host_trace)
        tb_note($sformatf("submit %0d %s part %0d lba %0d units %0d slot %0d", c.id, c.opcode.name(), c.part, c.lba,
                          c.units, sq_tail));
      pending.push_back(c);
      in_flight++;
      sq_tail = (sq_tail + 1) % RingEntries;

      // Ring the doorbell with the tail as it stands once the port is taken.
      // A second submitting thread can pass a waiting doorbell on the register
      // port, and an older tail written after a newer one moves SQ_TAIL back.
      regs.lock();
      @(negedge vif.clk);
      regs.write(RegSqTail, sq_tail, resp, 1);
      if (resp != 2'b00 && vif.rst_n) tb_error($sformatf("doorbell write of SQ_TAIL got response %0d", resp));
    endtask

    // Convenience builders
    task automatic write(int unsigned part, int unsigned lba, int unsigned units, int unsigned hint = 0,
                         int expect_status = -1);
      host_cmd c = new();
      c.opcode = OpcWrite;
      c.part = part;
      c.lba = lba;
      c.units = units;
      c.hint = hint;
      c.expect_status = expect_status;
      submit(c);
    endtask

    task automatic read(int unsigned part, int unsigned lba, int unsigned units, int expect_status = -1);
      host_cmd c = new();
      c.opcode = OpcRead;
      c.part = part;
      c.lba = lba;
      c.units = units;
      c.expect_status = expect_status;
      submit(c);
    endtask

    task automatic trim(int unsigned part, int unsigned lba, int unsigned units, int expect_status = -1);
      host_cmd c = new();
      c.opcode = OpcTrim;
      c.part = part;
      c.lba = lba;
      c.units = units;
      c.expect_status = expect_status;
      submit(c);
    endtask

    task automatic flush(int expect_status = 0);
      host_cmd c = new();
      c.opcode = OpcFlush;
      c.expect_status = expect_status;
      submit(c);
    endtask

    // Check a finished command against the model
    task automatic retire(host_cmd c);
      int result;
      if (c.expect_status >= 0 && c.status != c.expect_status)
        tb_error($sformatf("command %0d %s part %0d lba %0d units %0d: status %0h, expected %0h", c.id,
                           c.opcode.name(), c.part, c.lba, c.units, c.status, c.expect_status));

      // Flag LBA_RANGE that the test did not ask for, so that stimulus past a
      // partition's capacity does not pass unnoticed
      if (c.expect_status < 0 && c.status == StLbaRange)
        tb_error($sformatf("command %0d %s part %0d lba %0d units %0d: LBA_RANGE not expected, capacity %0d", c.id,
                           c.opcode.name(), c.part, c.lba, c.units, part_capacity[c.part]));
      result = c.status == StSuccess ? 0 : (c.status == StNoSpace ? 2 : 1);
      if (c.model_tracked) begin
        case (c.opcode)
          OpcWrite: begin
            mdl_write_end(int'(c.id), result);
            if (c.status == StSuccess)
              for (int unsigned u = 0; u < c.units; u++) begin
                int entry = mdl_host_entry(int'(c.map_idx + u));
                c.journal_keys.push_back(jrnl_key(JrHost, int'(c.map_idx + u), entry));
              end
          end
          OpcTrim: mdl_trim_end(int'(c.id), result);
          OpcRead: begin
            int lost = mdl_read_lost(int'(c.id));
            int bad;
            if (lost != 0 && c.status != StMediaError)
              tb_error($sformatf("command %0d READ part %0d lba %0d units %0d: %0d lost units but status %0h", c.id,
                                 c.part, c.lba, c.units, lost, c.status));
            bad = mdl_read_end(int'(c.id), longint'(c.buffer), c.status == StSuccess ? 1 : 0);
            if (bad != 0)
              tb_error($sformatf("command %0d READ part %0d lba %0d units %0d: %0d units wrong", c.id, c.part,
                                 c.lba, c.units, bad));
          end
          default: ;
        endcase
      end

      // a FLUSH completes after every earlier WRITE and TRIM, with their records durable
      if (c.opcode == OpcFlush && c.status == StSuccess && c.id > flushed_below) flushed_below = c.id;
      if (c.opcode == OpcFlush && c.status == StSuccess) begin
        logic [31:0] durable;
        regs.rd(RegJrnlDurable, durable);
        foreach (finished[i]) begin
          host_cmd w = finished[i];
          if (w.id > c.id || w.opcode != OpcWrite) continue;
          foreach (w.journal_keys[k]) begin
            int unsigned idx = int'((w.journal_keys[k] >> 30) & 64'h3fff_ffff);
            longint seq = -1;

            // Find the unit's record by its generation, because after an erase
            // the same PPA can hold the index again under a later record
            if (rec_gens.exists(idx))
              foreach (rec_gens[idx][r])
                if (seq < 0 && rec_gens[idx][r].gen == int'(w.gen)) seq = longint'(rec_gens[idx][r].seq);
            if (seq < 0)
              tb_error($sformatf("FLUSH %0d: no journal record for command %0d map index %0h", c.id, w.id, idx));
            else if (!seq_reached(durable, 32'(seq) + 1))
              tb_error($sformatf("FLUSH %0d: record %0d of command %0d not below the durable pointer %0d", c.id,
                                 seq, w.id, durable));
          end
        end
        finished = finished.find(x) with (x.id > c.id);
      end
    endtask

    // Record a WRITE or TRIM in the shadow. A TRIM of an index that was never
    // written changes nothing that a read can see.
    function automatic void shadow_note(host_cmd c);
      if (c.opcode != OpcWrite && c.opcode != OpcTrim) return;
      for (int unsigned u = 0; u < c.units; u++) begin
        int unsigned idx = c.map_idx + u;
        if (c.opcode == OpcTrim && !shadow.exists(idx)) continue;
        shadow[idx].push_back('{c, c.opcode == OpcWrite ? c.gen : 0});
      end
    endfunction

    // Generations a unit may hold after a cut: the one of its last WRITE or
    // TRIM that a completed FLUSH covers, and of every later one, acknowledged
    // or not. Zero stands for an unmapped unit.
    function automatic void shadow_allowed(int unsigned idx, ref int unsigned gens[$], output int floor_gen);
      int floor = -1;
      gens.delete();
      floor_gen = -1;
      if (!shadow.exists(idx)) begin
        gens.push_back(0);
        floor_gen = 0;
        return;
      end
      foreach (shadow[idx][i]) begin
        host_cmd w = shadow[idx][i].cmd;
        if (w.id < flushed_below && w.done && w.status == StSuccess) floor = i;
      end
      if (floor < 0) gens.push_back(0);
      else floor_gen = int'(shadow[idx][floor].gen);
      for (int i = floor < 0 ? 0 : floor; i < shadow[idx].size(); i++) gens.push_back(shadow[idx][i].gen);
    endfunction

    // After a mount has been read back, what it returned is the new floor
    function automatic void shadow_settle(int unsigned idx, int unsigned gen);
      if (recovered == null) begin
        recovered = new();
        recovered.id = 0;
        recovered.done = 1;
        recovered.status = StSuccess;
      end
      shadow[idx].delete();
      shadow[idx].push_back('{recovered, gen});
      if (flushed_below == 0) flushed_below = 1;
    endfunction

    // Poll the completion ring
    task automatic run_completions();
      running = 1;
      forever begin
        int unsigned taken = 0;
        @(negedge vif.clk);
        if (!vif.rst_n || !running) continue;
        // A reset while a FLUSH is retired ends the pass, because DRAM no longer holds the ring
        while (consume && vif.rst_n && running) begin
          longint unsigned at = CqBase + CqEntryBytes * cq_head;
          logic [127:0] image;
          cq_entry_t e;
          host_cmd c;
          for (int w = 0; w < 4; w++) image[32*w+:32] = tb_dram_rd32(at + 4 * w);
          e = cq_entry_t'(image);
          if (e.phase != phase) break;
          if (e.reserved_0 != 0 || e.reserved_1 != 0 || e.reserved_2 != 0 || e.reserved_3 != 0)
            tb_error($sformatf("completion at %0d has nonzero reserved bits", cq_head));
          cq_head = (cq_head + 1) % RingEntries;
          if (cq_head == 0) phase = !phase;
          taken++;
          // Take the head from the register only, because an entry's SQ_HEAD can lag it
          if (!by_cid.exists(e.cid)) begin
            tb_error($sformatf("completion for unknown CID %0d", e.cid));
            continue;
          end
          c = by_cid[e.cid];
          by_cid.delete(e.cid);
          if (host_trace) tb_note($sformatf("complete %0d status %0h sq_head %0d", e.cid, e.status, e.sq_head));
          c.status = e.status;
          c.done = 1;
          c.done_cycle = cycle;
          completions++;
          in_flight--;
          if (status_seen.exists(c.status)) status_seen[c.status]++;
          else status_seen[c.status] = 1;
          foreach (pending[i])
            if (pending[i] == c) begin
              pending.delete(i);
              break;
            end
          // an earlier overlapping WRITE or TRIM must have completed already
          if (c.opcode == OpcWrite || c.opcode == OpcTrim)
            foreach (pending[i]) begin
              host_cmd o = pending[i];
              if (o.id < c.id && (o.opcode == OpcWrite || o.opcode == OpcTrim) && o.part == c.part &&
                  o.model_tracked && c.model_tracked && o.lba < c.lba + c.units && c.lba < o.lba + o.units)
                tb_error($sformatf("command %0d completed before the earlier overlapping command %0d", c.id, o.id));
            end
          if (c.opcode == OpcFlush)
            foreach (pending[i])
              if (pending[i].id < c.id && (pending[i].opcode == OpcWrite || pending[i].opcode == OpcTrim))
                tb_error($sformatf("FLUSH %0d completed before the earlier command %0d", c.id, pending[i].id));
          if (c.opcode == OpcWrite) begin
            finished.push_back(c);
            if (c.done_cycle - c.submit_cycle > write_life_max[c.part[0]])
              write_life_max[c.part[0]] = c.done_cycle - c.submit_cycle;
          end
          retire(c);
        end
        if (taken != 0) regs.wr(RegCqHead, cq_head);
      end
    endtask

    // Longest time a WRITE of the partition has been in flight, finished or not
    function automatic longint unsigned write_life_bound(int unsigned part);
      longint unsigned bound = write_life_max[part[0]];
      foreach (pending[i])
        if (pending[i].opcode == OpcWrite && pending[i].part == part && cycle - pending[i].submit_cycle > bound)
          bound = cycle - pending[i].submit_cycle;
      return bound;
    endfunction

    // Wait until every submitted command has completed
    task automatic drain(longint unsigned limit = 2_000_000);
      longint unsigned start = cycle;
      while (in_flight != 0) begin
        @(negedge vif.clk);
        if (cycle - start > limit) begin
          tb_error($sformatf("%0d commands still in flight after %0d cycles", in_flight, limit));
          foreach (pending[i])
            if (i < 8)
              tb_note($sformatf("  pending %0d %s part %0d lba %0d units %0d", pending[i].id, pending[i].opcode.name(),
                                pending[i].part, pending[i].lba, pending[i].units));
          break;
        end
      end
    endtask
  endclass

endpackage
