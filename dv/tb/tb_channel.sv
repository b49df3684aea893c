// Channel controller and NAND model

module tb_channel
  import mw_pkg::*;
  import mw_tb_pkg::*;
#(
  parameter int Ch = 0
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  die_req_t   req_i,
  input  logic       req_valid_i,
  output logic       req_ready_o,
  input  die_unit_t  unit_i,
  input  logic       unit_valid_i,
  output logic       unit_ready_o,
  output die_rsp_t   rsp_o,
  output logic       rsp_valid_o,
  input  logic       rsp_ready_i,
  output die_runit_t runit_o,
  output logic       runit_valid_o,
  input  logic       runit_ready_i
);

  localparam int Dies = MaxDiesPerCh;
  localparam int SlotProg = 0;
  localparam int SlotRead = 1;
  localparam int SlotPf = 2;
  localparam int StWaitUnits = 0;
  localparam int StReady = 1;
  localparam int StBusy = 2;
  localparam int StOutput = 3;

  typedef struct {
    bit          valid;
    die_req_t    hdr;
    die_unit_t   units[UnitsPerProgram];
    int          received;
    longint      seq;
    int          state;
    die_status_e unit_status[UnitsPerProgram];
    die_status_e status;
    bit          held;
    longint unsigned release_at;
    bit          fail_held;
    bit          marked;
  } op_t;

  op_t slots[Dies][3];
  longint accept_seq;
  bit tag_busy[16];

  // die engines
  bit busy[Dies];
  int busy_slot[Dies];
  longint unsigned busy_end[Dies];

  // unit channel: operations waiting for unit beats, in header order
  int unit_wait_die[$];
  int unit_wait_slot[$];

  // output: finished operations in order
  int out_die[$];
  int out_slot[$];
  int out_beat;
  int out_sel = -1;

  // flash state, kept across resets of the block
  int next_page[Dies][MaxPlanes][MaxSuperblocks];
  bit block_torn[Dies][MaxPlanes][MaxSuperblocks];
  bit page_torn[longint];
  int page_ecc[longint];
  oob_t unit_oob[longint];
  int unsigned flash_epoch_seen;

  // last write sequence programmed on each die
  longint unsigned last_seq[Dies];

  // Keep the model's operations in a class. Verilator inlines module functions
  // into the clocked block and clears all of their locals at every edge, which
  // took about a tenth of a run over the eight channels.
  class channel_ops;

    function automatic int kind_slot(die_req_t h);
      if (h.op == DieRead) return SlotRead;
      if (h.op == DieProgram && h.pf) return SlotPf;
      return SlotProg;
    endfunction

    function automatic void clear_flash();
      for (int d = 0; d < Dies; d++)
        for (int p = 0; p < MaxPlanes; p++)
          for (int b = 0; b < MaxSuperblocks; b++) begin
            next_page[d][p][b] = 0;
            block_torn[d][p][b] = 0;
          end
      page_torn.delete();
      page_ecc.delete();
      unit_oob.delete();
    endfunction

    // Keep the testbench's count of executing operations by kind
    function automatic void note_busy(op_t op, int delta);
      if (op.hdr.op == DieProgram) busy_kind[op.units[0].oob.kind] += delta;
      if (op.hdr.op == DieErase) busy_erases += delta;
    endfunction

    function automatic void drop_operations();
      for (int d = 0; d < Dies; d++) begin
        if (busy[d]) note_busy(slots[d][busy_slot[d]], -1);
        for (int s = 0; s < 3; s++) slots[d][s].valid = 0;
        busy[d] = 0;
      end
      for (int t = 0; t < 16; t++) tag_busy[t] = 0;
      unit_wait_die.delete();
      unit_wait_slot.delete();
      out_die.delete();
      out_slot.delete();
      out_beat = 0;
      out_sel = -1;
    endfunction

    // Tear the operation in progress on each die
    function automatic void cut();
      for (int d = 0; d < Dies; d++) begin
        if (busy[d]) begin
          automatic op_t op = slots[d][busy_slot[d]];
          for (int p = 0; p < MaxPlanes; p++) begin
            if (!op.hdr.plane_mask[p]) continue;
            if (op.hdr.op == DieProgram) begin
              page_torn[page_key(Ch, d, p, op.hdr.block, op.hdr.page)] = 1;
              if (next_page[d][p][op.hdr.block] <= int'(op.hdr.page))
                next_page[d][p][op.hdr.block] = int'(op.hdr.page) + 1;
            end else if (op.hdr.op == DieErase) begin
              block_torn[d][p][op.hdr.block] = 1;
            end
          end
          if (op.hdr.op == DieProgram) torn_programs++;
          if (op.hdr.op == DieErase) torn_erases++;
          if (op.hdr.op != DieRead)
            tb_note($sformatf("ch%0d die%0d: cut tears a %s of block %0d page %0d (%s)", Ch, d, op.hdr.op.name(),
                              op.hdr.block, op.hdr.page, op.units[0].oob.kind.name()));
        end
      end
      drop_operations();
    endfunction

    function automatic void check_header(die_req_t h);
      automatic int s = kind_slot(h);
      string where = $sformatf("ch%0d die%0d %s tag %0d", Ch, h.die, h.op.name(), h.tag);

      if (Ch >= int'(geo_channels)) tb_error($sformatf("%s: operation on a channel outside the geometry", where));
      if (int'(h.die) >= int'(geo_dies)) tb_error($sformatf("%s: die outside the geometry", where));
      if (tag_busy[h.tag]) tb_error($sformatf("%s: tag reused while in use", where));
      if (slots[h.die][s].valid) tb_error($sformatf("%s: second operation for an occupied slot", where));
      if (h.pf && (h.op != DieProgram || pwr_fail_seen == 0))
        tb_error($sformatf("%s: power-fail operation without pwr_fail_i", where));
      if (h.op != DieStatus && int'(h.block) >= int'(geo_blocks)) tb_error($sformatf("%s: block %0d outside", where, h.block));
      if ((h.op == DieRead || h.op == DieProgram) && int'(h.page) >= int'(geo_pages))
        tb_error($sformatf("%s: page %0d outside", where, h.page));
      if (h.op != DieStatus && (h.plane_mask == 0 || (geo_planes == 1 && h.plane_mask[1])))
        tb_error($sformatf("%s: plane mask %b", where, h.plane_mask));
      case (h.op)
        DieRead: begin
          if (h.count < 1 || h.count > 4) tb_error($sformatf("%s: count %0d", where, h.count));
          if (h.plane_mask != (2'b01 << h.first.plane)) tb_error($sformatf("%s: plane mask %b", where, h.plane_mask));
        end
        DieProgram: begin
          if (int'(h.count) != 4 * $countones(h.plane_mask)) tb_error($sformatf("%s: count %0d", where, h.count));
        end
        default: begin
          if (h.count != 0) tb_error($sformatf("%s: count %0d", where, h.count));
          if (h.op == DieErase && h.page != 0) tb_error($sformatf("%s: page %0d", where, h.page));
        end
      endcase
    endfunction

    // Unit order: PROGRAM plane 0 units 0-3 then plane 1, READ increasing units of one plane
    function automatic void check_units(op_t op);
      string where = $sformatf("ch%0d die%0d %s tag %0d", Ch, op.hdr.die, op.hdr.op.name(), op.hdr.tag);
      if (op.hdr.op == DieProgram) begin
        automatic int i = 0;
        for (int p = 0; p < MaxPlanes; p++) begin
          if (!op.hdr.plane_mask[p]) continue;
          for (int u = 0; u < 4; u++) begin
            if (op.units[i].plane != p[0] || op.units[i].unit != u[1:0])
              tb_error($sformatf("%s: unit %0d is plane %0d unit %0d", where, i, op.units[i].plane, op.units[i].unit));
            i++;
          end
        end
      end else if (op.hdr.op == DieRead) begin
        for (int i = 0; i < op.received; i++) begin
          if (op.units[i].plane != op.hdr.first.plane) tb_error($sformatf("%s: units of two planes", where));
          if (i > 0 && op.units[i].unit <= op.units[i-1].unit) tb_error($sformatf("%s: units not increasing", where));
        end
      end
      for (int i = 0; i < op.received; i++)
        if (op.hdr.op != DieErase && !op.hdr.oob_only && op.units[i].addr[11:0] != 0)
          tb_error($sformatf("%s: unit address %h not 4 KiB aligned", where, op.units[i].addr));
    endfunction

    function automatic int stage_slot(int die, bit pf);
      return (Ch * Dies + die) * 2 + int'(pf);
    endfunction

    // Placement and sequence of a programmed unit
    function automatic void check_oob(int d, die_req_t h, oob_t oob, longint pk, inout bit first_unit);
      string where = $sformatf("ch%0d die%0d blk %0d pg %0d", Ch, d, h.block, h.page);
      if (oob.kind == OobHost || oob.kind == OobGc) begin
        automatic int p = int'(oob.aux[3]);
        if (int'(h.block) < part_sb_first[p] || int'(h.block) > part_sb_last[p])
          tb_error($sformatf("%s: unit of partition %0d outside its superblocks", where, p));
      end else if (oob.kind >= OobJournal) begin
        if (int'(h.block) < meta_sb_first || int'(h.block) > meta_sb_last)
          tb_error($sformatf("%s: metadata unit outside the metadata superblocks", where));
      end
      if (oob.kind != OobParity) begin
        // A sequence may come back only once every unit that carried it is erased
        if (seq_seen.exists(oob.seq))
          tb_rule("write_seq", $sformatf("%s: write sequence %0d used twice (kind %s)", where, oob.seq, oob.kind.name()));
        seq_seen[oob.seq] = 1;
        page_seqs[pk].push_back(oob.seq);
        if (first_unit) first_unit = 0;
        else if (oob.seq <= last_seq[d])
          tb_rule("write_seq", $sformatf("%s: write sequence %0d not above %0d within one program (kind %s)", where,
                                         oob.seq, last_seq[d], oob.kind.name()));
        last_seq[d] = oob.seq;
      end
    endfunction

    // Keep a program that carries a unit of kind hold_kind waiting at its die. A
    // power-fail program is never held, because it carries the ring's journal units.
    function automatic void mark_hold(int d, int s);
      bit match = 0;
      if (slots[d][s].hdr.op != DieProgram || slots[d][s].hdr.pf || hold_kind == 0 || hold_count == 0) return;
      for (int i = 0; i < slots[d][s].received; i++) if (int'(slots[d][s].units[i].oob.kind) == int'(hold_kind)) match = 1;
      if (!match) return;
      slots[d][s].marked = 1;
      held_programs++;
      if (hold_count > 0) hold_count--;
      tb_note($sformatf("ch%0d die%0d: program to block %0d page %0d held at the die", Ch, d, slots[d][s].hdr.block,
                        slots[d][s].hdr.page));
    endfunction

    function automatic bit holds_gc_unit(op_t op);
      if (op.hdr.op != DieProgram) return 0;
      for (int i = 0; i < op.received; i++) if (op.units[i].oob.kind == OobGc) return 1;
      return 0;
    endfunction

    // GC reads, GC erases and the write sequence as they reach the die port
    function automatic void observe_header(die_req_t h);
      automatic int block = int'(h.block);
      case (h.op)
        DieProgram: begin
          programs_in_flight[block] = programs_in_flight.exists(block) ? programs_in_flight[block] + 1 : 1;
          victim_logged.delete(block);
          if (h.first.oob.kind != OobParity) mdl_sbt_seq(longint'(h.first.oob.seq));
          if (h.first.oob.kind == OobGc) gc_programs++;
          if (record_host_programs && h.first.oob.kind == OobHost) host_prog_cycle[h.first.oob.word].push_back(cycle);
        end
        DieRead: begin
          if (gc_watch && is_gc_buffer(longint'(h.first.addr)) && is_data_block(block)) begin
            gc_reads++;
            gc_touch(block);
          end
        end
        DieErase: begin
          if (gc_watch && is_data_block(block)) begin
            gc_erases++;
            gc_touch(block);
            void'(mdl_sbt_erase(block));
            if (programs_in_flight.exists(block) && programs_in_flight[block] > 0)
              tb_error($sformatf("ch%0d die%0d: erase of superblock %0d while %0d programs into it are outstanding", Ch,
                                 h.die, block, programs_in_flight[block]));
          end
        end
        default: ;
      endcase
    endfunction

    // Class of a program: metadata by its block, host data or GC by its first unit, -1 for others
    function automatic int program_class(op_t op);
      if (int'(op.hdr.block) >= meta_sb_first && int'(op.hdr.block) <= meta_sb_last) return ProgClassMeta;
      if (op.units[0].oob.kind == OobHost) return ProgClassHost;
      if (op.units[0].oob.kind == OobGc) return ProgClassGc;
      return -1;
    endfunction

    // Apply a finished operation to the flash
    function automatic void complete(int d, int s);
      automatic op_t op = slots[d][s];
      automatic die_req_t h = op.hdr;
      string where = $sformatf("ch%0d die%0d %s blk %0d pg %0d", Ch, d, h.op.name(), h.block, h.page);
      op.status = DieOk;
      case (h.op)
        DieProgram: begin
          bit fail = 0;
          bit first_unit = 1;
          bit hold = 0;
          stat_programs++;
          for (int p = 0; p < MaxPlanes; p++) begin
            if (!h.plane_mask[p]) continue;
            if (factory_bad.exists(block_key(Ch, d, p, h.block))) begin
              tb_error($sformatf("%s plane %0d: program of a factory bad block", where, p));
              stat_bad_touched++;
              fail = 1;
            end

            // A block whose format erase failed must not be programmed
            if (grown_bad.exists(block_key(Ch, d, p, h.block))) begin
              tb_rule("erase_failed_program", $sformatf("%s plane %0d: program of a block whose erase failed", where, p));
              fail = 1;
            end
            // A block whose program failed takes no program once its superblock has
            // been erased, because the erase follows the retirement
            if (retired_block.exists(block_key(Ch, d, p, h.block)) && retired_block[block_key(Ch, d, p, h.block)] == 2)
              tb_rule("retired_block_used", $sformatf("%s plane %0d: program of a block whose program failed", where, p));
            if (block_torn[d][p][h.block]) fail = 1;
            if (int'(h.page) < next_page[d][p][h.block])
              tb_error($sformatf("%s plane %0d: page programmed twice without erase (next %0d)", where, p,
                                 next_page[d][p][h.block]));
            else if (int'(h.page) > next_page[d][p][h.block])
              tb_error($sformatf("%s plane %0d: page out of order (next %0d)", where, p, next_page[d][p][h.block]));
          end
          if (prog_fail_permille != 0 && (prog_fail_kind == 0 || int'(op.units[0].oob.kind) == int'(prog_fail_kind))
              && !(prog_fail_one_die && sb_die_lost.exists(int'(h.block))) && ($urandom % 1000) < prog_fail_permille)
            fail = 1;
          if ((fail_program_block == int'(h.block) ||
               (fail_program_block == -3 && int'(h.block) >= meta_sb_first && int'(h.block) <= meta_sb_last)) &&
              (!fail_program_ckpt || op.units[0].oob.kind inside {[OobCkptMap : OobCkptBbt]})) begin
            if (fail_program_skip > 0) begin
              fail_program_skip--;
            end else begin
              fail = 1;
              fail_program_block = -1;
              hold = (fail_program_hold != 0);
              if (fail_then_data != 0) begin
                fail_data_ch = Ch;
                fail_data_die = d;
                fail_data_left = fail_then_data;
                fail_then_data = 0;
              end
            end
          end else if (fail_data_left > 0 && fail_data_ch == Ch && fail_data_die == d && !h.pf &&
                       is_data_block(int'(h.block))) begin
            fail = 1;
            fail_data_left--;
          end

          // Fail the first program of each metadata superblock on the chosen die
          if (fail_meta_channel == Ch && d == 0 && !h.pf && int'(h.block) >= meta_sb_first &&
              int'(h.block) <= meta_sb_last && !fail_meta_taken.exists(int'(h.block))) begin
            fail = 1;
            fail_meta_taken[int'(h.block)] = 1;
            tb_note($sformatf("%s: first program of the die in metadata superblock %0d fails as asked", where, h.block));
          end

          // Count the program in its class and fail the one asked for
          if (!h.pf && program_class(op) >= 0) begin
            automatic int k = program_class(op);
            class_programs[k]++;
            foreach (class_fail_at[k][i])
              if (class_fail_at[k][i] == class_programs[k]) begin
                fail = 1;
                class_fails[k]++;
                tb_note($sformatf("%s: program %0d of class %0d fails as asked", where, class_programs[k], k));
              end
          end
          if (hold) begin
            fail_held_ch = Ch;
            fail_held_die = d;
            fail_held_block = int'(h.block);
            fail_held_planes = h.plane_mask;
            fail_held_page = int'(h.page);
            fail_held_from = cycle;
            fail_held_until = cycle + fail_program_hold;
          end
          for (int p = 0; p < MaxPlanes; p++)
            if (h.plane_mask[p]) next_page[d][p][h.block] = int'(h.page) + 1;
          if (fail) begin
            op.status = DieProgFail;
            stat_prog_fails++;
            sb_die_lost[int'(h.block)] = 1;
            for (int p = 0; p < MaxPlanes; p++)
              if (h.plane_mask[p]) begin
                page_torn[page_key(Ch, d, p, h.block, h.page)] = 1;
                if (!h.pf && !retired_block.exists(block_key(Ch, d, p, h.block)))
                  retired_block[block_key(Ch, d, p, h.block)] = 1;
              end
          end else begin
            for (int i = 0; i < op.received; i++) begin
              automatic die_unit_t u = op.units[i];
              automatic longint pk = page_key(Ch, d, u.plane, h.block, h.page);
              longint word;
              int uniform;
              tb_nand_commit(stage_slot(d, h.pf), i, block_key(Ch, d, u.plane, h.block), h.page, u.unit);
              unit_oob[pk * 4 + u.unit] = u.oob;
              if (page_torn.exists(pk)) page_torn.delete(pk);
              if (i == 0 || u.plane != op.units[i-1].plane) begin
                automatic int level = 0;
                if (($urandom % 1000) < ecc_never_permille) level = 8;
                else if (($urandom % 1000) < ecc_retry_permille) level = 1 + ($urandom % ecc_level_max);
                page_ecc[pk] = level;
              end
              uniform = tb_stage_uniform(stage_slot(d, h.pf), i, word);
              check_oob(d, h, u.oob, pk, first_unit);
              mdl_fault_program(int'(h.block), int'(h.page), Ch * 8 + d * 2 + int'(u.plane), int'(u.unit),
                                int'(u.oob.kind));
              ckpt_check_unit(u.oob, longint'(u.addr));
              if (u.oob.kind == OobHost) stat_program_units_host++;
              if (u.oob.kind == OobCkptMap) ckpt_map_done[u.oob.index] = cycle;
              if (u.oob.kind inside {[OobCkptMap : OobCkptBbt]})
                ckpt_on_flash[(longint'(u.oob.kind) << 32) | longint'(u.oob.index)] = 1;
              if (u.oob.kind == OobCkptSbt && watch_sb >= 0 && int'(u.oob.index) == watch_sb / 256) begin
                automatic bit [127:0] entry;
                tb_dram_rd128(longint'(u.addr) + 16 * (watch_sb % 256), entry);
                watch_sb_entries.push_back(entry);
              end
              if (u.oob.kind == OobGc) gc_unit_cycle[u.oob.word] = cycle;
              if (u.oob.kind == OobJournal) journal_units_done++;
              if (u.oob.kind == OobGc) begin
                automatic longint unsigned addr = longint'(u.addr);
                automatic int src = gc_src_of_addr.exists(addr) ? int'(gc_src_of_addr[addr]) : -1;
                automatic int ppa = int'(make_ppa(h.block, h.page, Ch, d, u.plane, u.unit));
                gc_program_units++;
                if (model_stale) stale_gc_programs.push_back('{int'(u.oob.word), ppa, src, uniform, word});
                else void'(mdl_gc_program(int'(u.oob.word), ppa, src, uniform, word));
              end else begin
                void'(mdl_program(int'(u.oob.kind), int'(u.oob.word),
                                  int'(make_ppa(h.block, h.page, Ch, d, u.plane, u.unit)), uniform, word));
              end
            end
          end
        end
        DieErase: begin
          bit fail = 0;
          stat_erases++;
          for (int p = 0; p < MaxPlanes; p++)
            if (h.plane_mask[p] && factory_bad.exists(block_key(Ch, d, p, h.block))) begin
              tb_error($sformatf("%s plane %0d: erase of a factory bad block", where, p));
              stat_bad_touched++;
              fail = 1;
            end
          for (int p = 0; p < MaxPlanes; p++)
            if (h.plane_mask[p] && retired_block.exists(block_key(Ch, d, p, h.block)))
              tb_rule("retired_block_used", $sformatf("%s plane %0d: erase of a block whose program failed", where, p));
          seal_retired(int'(h.block));
          if (erase_fail_permille != 0 && ($urandom % 1000) < erase_fail_permille) fail = 1;
          if ((fail_erase_block == int'(h.block) || (fail_erase_block == -2 && is_data_block(int'(h.block))))
              && fail_erase_left > 0) begin
            fail = 1;
            fail_erase_left--;
          end
          if (fail) begin
            op.status = DieEraseFail;
            stat_erase_fails++;
            sb_die_lost[int'(h.block)] = 1;
            for (int p = 0; p < MaxPlanes; p++)
              if (h.plane_mask[p]) grown_bad[block_key(Ch, d, p, h.block)] = 1;
          end else begin
            for (int p = 0; p < MaxPlanes; p++) begin
              if (!h.plane_mask[p]) continue;
              for (int pg = 0; pg < next_page[d][p][h.block] || pg < int'(geo_pages); pg++) begin
                automatic longint pk = page_key(Ch, d, p, h.block, pg);
                if (page_torn.exists(pk)) page_torn.delete(pk);
                if (page_ecc.exists(pk)) page_ecc.delete(pk);
                for (int u = 0; u < 4; u++) if (unit_oob.exists(pk * 4 + u)) unit_oob.delete(pk * 4 + u);
                if (page_seqs.exists(pk)) begin
                  foreach (page_seqs[pk][k]) if (seq_seen.exists(page_seqs[pk][k])) seq_seen.delete(page_seqs[pk][k]);
                  page_seqs.delete(pk);
                end
              end
              tb_nand_erase(block_key(Ch, d, p, h.block), int'(geo_pages));
              mdl_fault_erase(int'(h.block), Ch * 8 + d * 2 + p);
              if (grown_bad.exists(block_key(Ch, d, p, h.block))) grown_bad.delete(block_key(Ch, d, p, h.block));
              next_page[d][p][h.block] = 0;
              block_torn[d][p][h.block] = 0;
            end
          end
        end
        DieRead: begin
          stat_reads++;
          for (int i = 0; i < op.received; i++) begin
            automatic die_unit_t u = op.units[i];
            automatic longint pk = page_key(Ch, d, u.plane, h.block, h.page);
            automatic int level = page_ecc.exists(pk) ? page_ecc[pk] : 0;
            if (forced_ecc.exists(pk) && !(h.oob_only && forced_data_only.exists(pk))) level = int'(forced_ecc[pk]);
            stat_read_units++;
            if (block_torn[d][u.plane][h.block] || page_torn.exists(pk)) op.unit_status[i] = DieUncorr;
            else if (int'(h.page) >= next_page[d][u.plane][h.block]) op.unit_status[i] = DieOk;
            else if (level != 0 && (level >= 8 || int'(h.retry) < level)) op.unit_status[i] = DieUncorr;
            else op.unit_status[i] = DieOk;
            if (op.unit_status[i] == DieUncorr) op.status = DieUncorr;
          end
        end
        default: ;
      endcase
      // Hold the answer back while the die goes on with its next operation
      op.release_at = 0;
      op.fail_held = 0;
      if (delay_rsp_block == int'(h.block) && delay_rsp_op == h.op) op.release_at = cycle + delay_rsp_cycles;
      if (h.op == DieProgram && op.status == DieProgFail && fail_held_ch == Ch && fail_held_die == d &&
          fail_held_from == cycle && fail_held_block == int'(h.block))
        op.fail_held = 1;
      op.state = StOutput;
      slots[d][s] = op;
    endfunction

    // Move a read unit to DRAM and build its beat
    function automatic die_runit_t read_unit(int d, int s, int i);
      automatic op_t op = slots[d][s];
      automatic die_unit_t u = op.units[i];
      automatic longint pk = page_key(Ch, d, u.plane, op.hdr.block, op.hdr.page);
      die_runit_t r;
      r.tag = op.hdr.tag;
      r.plane = u.plane;
      r.unit = u.unit;
      r.status = op.unit_status[i];
      r.oob = '0;
      if (int'(op.hdr.page) < next_page[d][u.plane][op.hdr.block] && unit_oob.exists(pk * 4 + u.unit))
        r.oob = unit_oob[pk * 4 + u.unit];
      if (r.status == DieUncorr) r.oob = oob_t'({$urandom, $urandom, $urandom, $urandom});
      if (is_gc_buffer(longint'(u.addr)) && !op.hdr.oob_only) begin
        gc_src_of_addr[longint'(u.addr)] = make_ppa(op.hdr.block, op.hdr.page, Ch, d, u.plane, u.unit);
        gc_read_units++;
        if (r.status == DieUncorr) gc_uncorrectable_units++;
      end
      if (record_read_ppa && is_host_buffer(longint'(u.addr)) && !op.hdr.oob_only)
        host_read_ppa[longint'(u.addr)] = make_ppa(op.hdr.block, op.hdr.page, Ch, d, u.plane, u.unit);
      if (!op.hdr.oob_only)
        tb_nand_read(block_key(Ch, d, u.plane, op.hdr.block), int'(op.hdr.page), int'(u.unit), longint'(u.addr),
                     r.status == DieUncorr ? 1 : 0);
      return r;
    endfunction

  endclass

  channel_ops ops = new();

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (busy.or() || out_die.size() != 0 || unit_wait_die.size() != 0 || accept_seq != 0) begin
        ops.cut();
        accept_seq = 0;
      end
      req_ready_o <= 1'b0;
      unit_ready_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      runit_valid_o <= 1'b0;
      rsp_o <= '0;
      runit_o <= '0;
    end else begin
      if (flash_epoch_seen != flash_epoch) begin
        flash_epoch_seen = flash_epoch;
        ops.clear_flash();
        ops.drop_operations();
      end

      // header
      if (req_valid_i && req_ready_o) begin
        automatic int s = ops.kind_slot(req_i);
        op_t op;
        ops.check_header(req_i);
        if (die_trace)
          tb_note($sformatf("ch%0d die%0d %s tag %0d blk %0d pg %0d mask %b count %0d retry %0d unit0 %0d addr %h oob %h",
                            Ch, req_i.die, req_i.op.name(), req_i.tag, req_i.block, req_i.page, req_i.plane_mask,
                            req_i.count, req_i.retry, req_i.first.unit, req_i.first.addr, req_i.first.oob));
        op.valid = 1;
        op.hdr = req_i;
        op.units[0] = req_i.first;
        op.received = req_i.count == 0 ? 0 : 1;
        op.seq = ++accept_seq;
        op.held = 0;
        op.marked = 0;
        op.state = (req_i.count > 1) ? StWaitUnits : StReady;
        op.status = DieOk;
        for (int i = 0; i < UnitsPerProgram; i++) op.unit_status[i] = DieOk;
        tag_busy[req_i.tag] = 1;
        if (req_i.op == DieProgram) tb_nand_stage(ops.stage_slot(req_i.die, req_i.pf), 0, longint'(req_i.first.addr));
        if (req_i.op == DieProgram && req_i.first.oob.kind == OobHost && first_host_prog_cycle == 0)
          first_host_prog_cycle = cycle;
        if (req_i.op == DieErase && !model_stale) void'(mdl_erase(int'(req_i.block)));
        ops.observe_header(req_i);
        if (op.state == StReady) ops.check_units(op);
        slots[req_i.die][s] = op;
        if (req_i.count > 1) begin
          unit_wait_die.push_back(int'(req_i.die));
          unit_wait_slot.push_back(s);
        end
      end

      // unit beats
      if (unit_valid_i && unit_ready_o) begin
        if (unit_wait_die.size() == 0) begin
          tb_error($sformatf("ch%0d: unit beat without an operation waiting for it", Ch));
        end else begin
          automatic int d = unit_wait_die[0];
          automatic int s = unit_wait_slot[0];
          automatic int i = slots[d][s].received;
          slots[d][s].units[i] = unit_i;
          if (die_trace)
            tb_note($sformatf("ch%0d die%0d unit %0d plane %0d unit %0d addr %h oob %h", Ch, d, i, unit_i.plane, unit_i.unit,
                              unit_i.addr, unit_i.oob));
          if (slots[d][s].hdr.op == DieProgram) begin
            tb_nand_stage(ops.stage_slot(d, slots[d][s].hdr.pf), i, longint'(unit_i.addr));
            if (unit_i.oob.kind != OobParity) mdl_sbt_seq(longint'(unit_i.oob.seq));
            if (record_host_programs && unit_i.oob.kind == OobHost) host_prog_cycle[unit_i.oob.word].push_back(cycle);
          end
          slots[d][s].received = i + 1;
          if (i + 1 == int'(slots[d][s].hdr.count)) begin
            slots[d][s].state = StReady;
            ops.check_units(slots[d][s]);
            ops.mark_hold(d, s);
            void'(unit_wait_die.pop_front());
            void'(unit_wait_slot.pop_front());
          end
        end
      end

      // die engines: finish, then start the next operation in acceptance order
      for (int d = 0; d < Dies; d++) begin
        if (busy[d] && cycle >= busy_end[d]) begin
          ops.note_busy(slots[d][busy_slot[d]], -1);
          ops.complete(d, busy_slot[d]);
          out_die.push_back(d);
          out_slot.push_back(busy_slot[d]);
          busy[d] = 0;
        end
        if (!busy[d]) begin
          automatic int pick = -1;
          if (slots[d][SlotPf].valid && slots[d][SlotPf].state <= StReady) begin
            pick = SlotPf;
          end else begin
            for (int s = 0; s < 2; s++)
              if (slots[d][s].valid && slots[d][s].state <= StReady && (pick < 0 || slots[d][s].seq < slots[d][pick].seq))
                pick = s;
          end
          if (pick >= 0 && slots[d][pick].state == StReady && hold_gc_programs && ops.holds_gc_unit(slots[d][pick])) begin
            if (!slots[d][pick].held) gc_programs_held++;
            slots[d][pick].held = 1;
            pick = -1;
          end
          if (pick >= 0 && slots[d][pick].marked && !hold_release) pick = -1;
          if (pick >= 0 && slots[d][pick].state == StReady) begin
            int unsigned t;
            case (slots[d][pick].hdr.op)
              DieRead: t = t_read;
              DieProgram: t = t_prog_max > t_prog ? t_prog + $urandom % (t_prog_max - t_prog + 1) : t_prog;
              DieErase: t = t_erase;
              default: t = t_status;
            endcase
            slots[d][pick].state = StBusy;
            busy[d] = 1;
            busy_slot[d] = pick;
            busy_end[d] = cycle + t;
            ops.note_busy(slots[d][pick], 1);
          end
        end
        if (busy[d]) stat_die_busy[Ch * Dies + d]++;
      end

      // read-unit and response beats of the oldest finished operation
      if (runit_valid_o && runit_ready_i) begin
        runit_valid_o <= 1'b0;
        out_beat++;
      end
      if (rsp_valid_o && rsp_ready_i) begin
        automatic int d = out_die[out_sel];
        automatic int s = out_slot[out_sel];
        out_die.delete(out_sel);
        out_slot.delete(out_sel);
        out_sel = -1;
        rsp_valid_o <= 1'b0;
        if (die_trace) tb_note($sformatf("ch%0d die%0d response tag %0d %s", Ch, d, rsp_o.tag, rsp_o.status.name()));
        tag_busy[slots[d][s].hdr.tag] = 0;
        if (slots[d][s].hdr.op == DieProgram) programs_in_flight[int'(slots[d][s].hdr.block)]--;
        slots[d][s].valid = 0;
        out_beat = 0;
      end else if (out_die.size() > 0 && !rsp_valid_o && !runit_valid_o && ($urandom % 100) < die_valid_pct) begin
        // Answer the oldest finished operation that is not held back. A held
        // failure follows fail_held_until, which a test may move while it waits.
        if (out_sel < 0)
          foreach (out_die[i])
            if (out_sel < 0 && (slots[out_die[i]][out_slot[i]].fail_held ? fail_held_until :
                                slots[out_die[i]][out_slot[i]].release_at) <= cycle)
              out_sel = i;
        if (out_sel >= 0) begin
          automatic op_t op = slots[out_die[out_sel]][out_slot[out_sel]];
          if (op.hdr.op == DieRead && out_beat < op.received) begin
            runit_o <= ops.read_unit(out_die[out_sel], out_slot[out_sel], out_beat);
            runit_valid_o <= 1'b1;
          end else begin
            rsp_o.tag <= op.hdr.tag;
            rsp_o.status <= op.status;
            rsp_valid_o <= 1'b1;
          end
        end
      end

      req_ready_o <= ($urandom % 100) < die_ready_pct;
      unit_ready_o <= ($urandom % 100) < die_ready_pct;
    end
  end

endmodule
