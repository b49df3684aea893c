// Mealworm-FTL top testbench package

package mw_tb_pkg;

  import mw_pkg::*;

  // Sparse DRAM and flash stores
  import "DPI-C" function void tb_dram_reset(input int seed);
  import "DPI-C" function void tb_dram_rd128(input longint addr, output bit [127:0] data);
  import "DPI-C" function void tb_dram_wr128(input longint addr, input bit [127:0] data, input int strb);
  import "DPI-C" function int unsigned tb_dram_rd32(input longint addr);
  import "DPI-C" function void tb_dram_wr32(input longint addr, input int unsigned data);
  import "DPI-C" function void tb_dram_fill64(input longint addr, input int bytes, input longint pattern);
  import "DPI-C" function int tb_dram_uniform(input longint addr, input int bytes, output longint word);
  import "DPI-C" function void tb_nand_reset();
  import "DPI-C" function void tb_nand_stage(input int slot, input int idx, input longint addr);
  import "DPI-C" function void tb_nand_commit(input int slot, input int idx, input int key, input int page,
                                              input int unit);
  import "DPI-C" function int tb_stage_uniform(input int slot, input int idx, output longint word);
  import "DPI-C" function void tb_nand_read(input int key, input int page, input int unit, input longint addr,
                                            input int mode);
  import "DPI-C" function void tb_nand_erase(input int key, input int pages);

  // Reference model
  import "DPI-C" function void mdl_reset();
  import "DPI-C" function void mdl_format();
  import "DPI-C" function longint mdl_sig(input int map_idx, input int gen);
  import "DPI-C" function void mdl_write_begin(input int cmd, input int map_idx, input int units, input int gen);
  import "DPI-C" function void mdl_write_end(input int cmd, input int result);
  import "DPI-C" function void mdl_trim_begin(input int cmd, input int map_idx, input int units);
  import "DPI-C" function void mdl_trim_end(input int cmd, input int result);
  import "DPI-C" function void mdl_read_begin(input int cmd, input int map_idx, input int units);
  import "DPI-C" function int mdl_read_end(input int cmd, input longint buffer, input int check);
  import "DPI-C" function int mdl_program(input int kind, input int map_idx, input int ppa, input int uniform,
                                          input longint word);
  import "DPI-C" function int mdl_erase(input int block);
  import "DPI-C" function int mdl_sb_count(input int sb);
  import "DPI-C" function int mdl_sb_known(input int sb);
  import "DPI-C" function int mdl_map_entry(input int map_idx);
  import "DPI-C" function int mdl_host_entry(input int map_idx);
  import "DPI-C" function int mdl_errors();
  import "DPI-C" function int mdl_programs_host();
  import "DPI-C" function int mdl_programs_gc();
  import "DPI-C" function int mdl_gc_program(input int map_idx, input int ppa, input int src_ppa, input int uniform,
                                             input longint word);
  import "DPI-C" function int mdl_is_lost(input int map_idx);
  import "DPI-C" function int mdl_read_lost(input int cmd);
  import "DPI-C" function int mdl_map_word_ok(input int map_idx, input int word);
  import "DPI-C" function int mdl_entry_count();
  import "DPI-C" function int mdl_entry_at(input int slot, output int map_idx);
  import "DPI-C" function void mdl_restore(input int map_idx, input int gen, input int ppa);
  import "DPI-C" function int mdl_phys_gen(input int ppa);

  // Superblock table and victim model
  import "DPI-C" function void mdl_sbt_format(input int shift, input int wl);
  import "DPI-C" function void mdl_sbt_formatting(input int on);
  import "DPI-C" function void mdl_sbt_part(input int p, input int enabled, input int first, input int last,
                                            input int policy);
  import "DPI-C" function void mdl_sbt_init(input int sb, input int capacity, input int bad);
  import "DPI-C" function void mdl_sbt_sync(input int sb, input int state, input int capacity, input int erase_count);
  import "DPI-C" function int mdl_sbt_unsynced(input int sb);
  import "DPI-C" function void mdl_sbt_set_retiring(input int sb);
  import "DPI-C" function void mdl_sbt_mark();
  import "DPI-C" function void mdl_sbt_seq(input longint seq);
  import "DPI-C" function int mdl_sbt_victim(input int sb, input int strict);
  import "DPI-C" function int mdl_sbt_erase(input int sb);
  import "DPI-C" function int mdl_jrec(input int typ, input int seq, input int map_idx, input int old_word,
                                       input int new_word);
  import "DPI-C" function int mdl_sbt_count(input int sb);
  import "DPI-C" function int mdl_sbt_count_at(input int sb, input int label);
  import "DPI-C" function int mdl_sbt_state(input int sb);
  import "DPI-C" function int mdl_sbt_capacity(input int sb);
  import "DPI-C" function int mdl_sbt_erase_count(input int sb);
  import "DPI-C" function int mdl_sbt_owner(input int sb);
  import "DPI-C" function int mdl_jmap(input int map_idx);
  import "DPI-C" function int mdl_sbt_errors();
  import "DPI-C" function int mdl_sbt_pending_records();
  import "DPI-C" function int mdl_sbt_next_record();
  import "DPI-C" function int mdl_sbt_predict(input int p);
  import "DPI-C" function int mdl_sbt_stat(input int p, input int which);
  import "DPI-C" function longint mdl_sbt_write_seq();
  import "DPI-C" function int mdl_sbt_relocs();
  import "DPI-C" function int mdl_sbt_losts();
  import "DPI-C" function void mdl_sbt_restore(input int sb, input int state, input int count, input int capacity,
                                               input int erase_count, input int owner);
  import "DPI-C" function void mdl_sbt_restore_map(input int map_idx, input int word);
  import "DPI-C" function void mdl_sbt_resume(input int next_seq);
  import "DPI-C" function void mdl_sbt_loose(input int on);
  import "DPI-C" function void mdl_sbt_mounting(input int on);
  import "DPI-C" function int mdl_sbt_retires();
  import "DPI-C" function int mdl_sbt_relocs_of(input int map_idx);
  import "DPI-C" function int mdl_sbt_zero_seq(input int sb);
  import "DPI-C" function void mdl_sbt_rules(input int members, input int pages, input int reserve, input int strict);
  import "DPI-C" function void mdl_sbt_set_aside(input int sb);
  import "DPI-C" function int mdl_sbt_judge_end();
  import "DPI-C" function int mdl_sbt_free(input int p);
  import "DPI-C" function longint mdl_sbt_invalid_closed(input int p);
  import "DPI-C" function int mdl_sbt_eligible(input int p);
  import "DPI-C" function int mdl_sbt_min_gain();
  import "DPI-C" function int mdl_sbt_victim_count(input int sb);
  import "DPI-C" function int mdl_sbt_stat_rules(input int p, input int which);

  // Media fault and reconstruction model
  import "DPI-C" function void mdl_fault_reset(input int channels, input int dies, input int planes);
  import "DPI-C" function void mdl_fault_mask(input int block, input longint mask);
  import "DPI-C" function void mdl_fault_force(input int block, input int page, input int member, input int on);
  import "DPI-C" function void mdl_fault_program(input int block, input int page, input int member, input int unit,
                                                 input int kind);
  import "DPI-C" function void mdl_fault_erase(input int block, input int member);
  import "DPI-C" function int mdl_fault_rebuild(input int ppa, input int open_rule, output int reads);
  import "DPI-C" function int mdl_fault_gc_source(input int ppa);
  import "DPI-C" function int mdl_fault_page_kind(input int block, input int page, input int member, input int unit);
  import "DPI-C" function int mdl_fault_parity_member(input int block);
  import "DPI-C" function int mdl_fault_bad_seen(input int block, input int member);
  import "DPI-C" function int mdl_fault_errors();

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegGeometry = 12'h020;
  localparam logic [11:0] RegBlocks = 12'h024;
  localparam logic [11:0] RegPages = 12'h028;
  localparam logic [11:0] RegSqBaseLo = 12'h040;
  localparam logic [11:0] RegSqBaseHi = 12'h044;
  localparam logic [11:0] RegCqBaseLo = 12'h048;
  localparam logic [11:0] RegCqBaseHi = 12'h04C;
  localparam logic [11:0] RegSqTail = 12'h050;
  localparam logic [11:0] RegCqHead = 12'h054;
  localparam logic [11:0] RegSqHead = 12'h058;
  localparam logic [11:0] RegCqTail = 12'h05C;
  localparam logic [11:0] RegMapBaseLo = 12'h060;
  localparam logic [11:0] RegMapBaseHi = 12'h064;
  localparam logic [11:0] RegBitmapBaseLo = 12'h068;
  localparam logic [11:0] RegBitmapBaseHi = 12'h06C;
  localparam logic [11:0] RegScratchBaseLo = 12'h070;
  localparam logic [11:0] RegScratchBaseHi = 12'h074;
  localparam logic [11:0] RegMetaSb = 12'h080;
  localparam logic [11:0] RegGcStart = 12'h084;
  localparam logic [11:0] RegGcReserve = 12'h088;
  localparam logic [11:0] RegBucketShift = 12'h08C;
  localparam logic [11:0] RegPaceLimit = 12'h090;
  localparam logic [11:0] RegPadTimeout = 12'h094;
  localparam logic [11:0] RegRetryMax = 12'h098;
  localparam logic [11:0] RegCkptRate = 12'h09C;
  localparam logic [11:0] RegWlThreshold = 12'h0A0;
  localparam logic [11:0] RegMinMembers = 12'h0A4;
  localparam logic [11:0] RegJrnlHead = 12'h0C0;
  localparam logic [11:0] RegJrnlDurable = 12'h0C4;
  localparam logic [11:0] RegPartCfg = 12'h100;
  localparam logic [11:0] RegPartSb = 12'h104;
  localparam logic [11:0] RegPartMapBase = 12'h108;
  localparam logic [11:0] RegPartCapacity = 12'h10C;
  localparam logic [11:0] RegPartWptr = 12'h110;
  localparam logic [11:0] RegPartFree = 12'h114;
  localparam logic [11:0] RegSbInfoSel = 12'h180;
  localparam logic [11:0] RegSbInfoCount = 12'h184;
  localparam logic [11:0] RegSbInfoCapacity = 12'h188;
  localparam logic [11:0] RegSbInfoState = 12'h18C;
  localparam logic [11:0] RegSbInfoErase = 12'h190;
  localparam logic [11:0] RegSbInfoMaskLo = 12'h194;
  localparam logic [11:0] RegSbInfoMaskHi = 12'h198;
  localparam logic [11:0] RegBbtEntry = 12'h1A0;
  localparam int unsigned PartStride = 'h20;

  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlFormat = 1;
  localparam int unsigned CtrlMount = 2;
  localparam int unsigned StatusEnabled = 0;
  localparam int unsigned StatusReady = 1;
  localparam int unsigned StatusFormatBusy = 2;
  localparam int unsigned StatusMountBusy = 3;
  localparam int unsigned StatusConfigError = 6;
  localparam int unsigned StatusBbtReady = 7;
  localparam int unsigned StatusSpaceError = 8;

  localparam int unsigned IdValue = 32'h4D57_0100;

  // DRAM placement used by every test
  localparam longint unsigned SqBase = 64'h00_1000_0000;
  localparam longint unsigned CqBase = 64'h00_1000_1000;
  localparam longint unsigned MapBase = 64'h01_0000_0000;
  localparam longint unsigned BitmapBase = 64'h02_0000_0000;
  localparam longint unsigned ScratchBase = 64'h03_0000_0000;
  localparam longint unsigned BufferBase = 64'h10_0000_0000;
  localparam longint unsigned JournalRing = ScratchBase + 64'h10_0000;

  // Simulation time and failures
  longint unsigned cycle;
  int unsigned errors;
  int unsigned error_limit = 30;

  function automatic void tb_error(string what);
    errors++;
    if (errors <= error_limit) $display("[%0d] ERROR %s", cycle, what);
  endfunction

  // Specification rules that are checked strictly only in their own tests,
  // so that one known violation does not hide the data checks of every test
  bit          strict_all;
  bit          strict_rule[string];
  int unsigned rule_warnings[string];

  function automatic void tb_rule(string rule, string what);
    if (strict_all || strict_rule.exists(rule)) begin
      tb_error($sformatf("%s: %s", rule, what));
    end else begin
      if (!rule_warnings.exists(rule)) begin
        rule_warnings[rule] = 0;
        $display("[%0d] WARNING %s: %s (checked strictly in its own test)", cycle, rule, what);
      end
      rule_warnings[rule]++;
    end
  endfunction

  function automatic void tb_note(string what);
    $display("[%0d] %s", cycle, what);
    $fflush();
  endfunction

  // DRAM knobs
  int unsigned dram_lat_min = 40;
  int unsigned dram_lat_max = 100;
  int unsigned dram_ready_pct = 70;
  int unsigned dram_valid_pct = 80;
  bit          dram_trace;
  bit          host_trace;
  bit          die_trace;

  // Die-port and flash knobs
  int unsigned die_ready_pct = 80;
  int unsigned die_valid_pct = 80;
  int unsigned t_read = 300;
  int unsigned t_prog = 1500;
  int unsigned t_prog_max;  // program times drawn from t_prog to this, 0 for t_prog alone
  int unsigned t_erase = 2000;
  int unsigned t_status = 20;
  int unsigned ecc_retry_permille;
  int unsigned ecc_never_permille;
  int unsigned ecc_level_max = 3;
  int unsigned prog_fail_permille;
  int unsigned prog_fail_kind;  // fail only programs whose first unit has this OOB kind, 0 any
  bit          prog_fail_one_die;  // random program failures spare the superblocks in sb_die_lost
  bit          sb_die_lost[int];  // superblock -> one of its dies failed a program or an erase
  int unsigned erase_fail_permille;

  // Flash geometry seen by the channel models (1-based counts)
  int unsigned geo_channels = 2;
  int unsigned geo_dies = 2;
  int unsigned geo_planes = 2;
  int unsigned geo_blocks = 64;
  int unsigned geo_pages = 64;

  // Factory bad blocks and forced ECC outcomes, keyed by flash block key
  bit          factory_bad[int];
  bit          grown_bad[int];  // erase failures seen
  // Program failures seen: 1 from the failure, 2 once an erase of its superblock has
  // begun, after which the block takes no program
  int          retired_block[int];

  // Any erase in a superblock seals the blocks of it that failed a program
  function automatic void seal_retired(int block);
    foreach (retired_block[k])
      if (retired_block[k] == 1 && (k % 2048) == block) retired_block[k] = 2;
  endfunction
  int unsigned forced_ecc[longint];  // page key -> retry level that reads it, 8 = never
  bit          forced_data_only[longint];  // page key -> its OOB alone still reads correctly

  // GC observation at the die ports. GC reads land in the GC unit buffers, and the
  // member reads of a reconstruction land in the rebuild buffers after them.
  localparam longint unsigned GcBufferBase = ScratchBase + 64'h20_0000;
  localparam longint unsigned GcBufferEnd = ScratchBase + 64'h30_0000;
  bit          gc_watch;  // set once format has finished
  bit          victim_strict;  // the test keeps the table quiet around each victim
  bit          space_rules_strict;  // superblock opens against the free-count rules are errors
  bit          hold_gc_programs;  // die models keep GC programs waiting
  int unsigned gc_programs_held;
  int unsigned gc_src_of_addr[longint unsigned];  // GC buffer -> source PPA
  int unsigned programs_in_flight[int];  // block -> PROGRAM operations accepted, not answered
  longint unsigned gc_reads, gc_read_units, gc_programs, gc_program_units, gc_erases;
  int unsigned victim_log[$];  // one entry per victim chosen, in the order GC chose them
  longint unsigned victim_cycle[$];
  bit          victim_logged[int];  // superblock -> logged since it was last programmed
  int unsigned gc_uncorrectable_units;
  bit          record_host_programs;
  int          fail_program_block = -1;  // the next PROGRAM into this block (-3 any metadata block) fails
  int          fail_program_skip;  // programs into fail_program_block that pass before it
  bit          fail_program_ckpt;  // only a program that starts with a checkpoint unit
  int unsigned fail_program_hold;  // cycles the response of that failure is held back
  int unsigned fail_then_data;  // data programs of the same die that fail after it
  int          fail_data_ch = -1;
  int          fail_data_die;
  int unsigned fail_data_left;
  int          fail_held_ch = -1;  // the held failure, once it has happened
  int          fail_held_die;
  int          fail_held_block;
  logic [1:0]  fail_held_planes;
  int          fail_held_page;
  longint unsigned fail_held_from;
  longint unsigned fail_held_until;
  // Programs counted by class (host data, GC, metadata), and the Nth of a class
  // (1-based, counted from the last clear) that fails
  localparam int ProgClassHost = 0;
  localparam int ProgClassGc = 1;
  localparam int ProgClassMeta = 2;
  int unsigned class_programs[3];
  int unsigned class_fail_at[3][$];
  int unsigned class_fails[3];
  int          fail_erase_block = -1;  // the next fail_erase_left ERASEs of this block (-2 any data block) fail
  int          fail_erase_left;
  int          fail_meta_channel = -1;  // the first program on die 0 of this channel into each metadata superblock fails
  bit          fail_meta_taken[int];  // metadata superblocks whose program on that die has failed

  int          delay_rsp_block = -1;  // responses of operations on this block are held back
  die_op_e     delay_rsp_op = DieRead;
  int unsigned delay_rsp_cycles;
  longint unsigned host_prog_cycle[int unsigned][$];  // map index -> HOST program headers
  longint unsigned desc_fetches[RingEntries][$];  // ring slot -> cycles its descriptors arrived

  function automatic bit is_host_buffer(longint unsigned addr);
    return addr >= BufferBase && addr < BufferBase + 64'h2000_0000;
  endfunction

  function automatic bit is_gc_buffer(longint unsigned addr);
    return addr >= GcBufferBase && addr < GcBufferEnd;
  endfunction

  function automatic bit is_data_block(int block);
    return (block >= part_sb_first[0] && block <= part_sb_last[0]) ||
           (block >= part_sb_first[1] && block <= part_sb_last[1]);
  endfunction

  // Log a victim at its first GC read or erase. A superblock can be chosen again
  // only after its erase and new programs, and the first program clears its mark.
  function automatic void gc_touch(int block);
    if (!gc_watch || !is_data_block(block) || victim_logged.exists(block)) return;
    if (mdl_sbt_state(block) != int'(SbVictim)) void'(mdl_sbt_victim(block, int'(victim_strict)));

    // zero-count superblocks passed over here were chosen before this one
    for (int p = 0; p < 2; p++)
      if (block >= part_sb_first[p] && block <= part_sb_last[p])
        for (int sb = part_sb_first[p]; sb <= part_sb_last[p]; sb++)
          if (sb != block && mdl_sbt_state(sb) == int'(SbVictim) && !victim_logged.exists(sb)) log_victim(sb);
    log_victim(block);
  endfunction

  function automatic void log_victim(int block);
    victim_log.push_back(block);
    victim_cycle.push_back(cycle);
    victim_logged[block] = 1;
  endfunction

  // Die-port statistics
  longint unsigned stat_programs, stat_reads, stat_erases, stat_read_units;
  longint unsigned stat_program_units_host, stat_bad_touched, stat_prog_fails, stat_erase_fails;
  longint unsigned stat_die_busy[MaxDies];  // cycles each die spends executing, index ch * 4 + die
  longint unsigned first_host_prog_cycle;  // header of the first program carrying host data, 0 before
  int unsigned pwr_fail_seen;
  int unsigned flash_epoch;  // bump to erase the flash models

  // Power cuts: operations torn so far, and programs the die models keep waiting
  int unsigned torn_programs;
  int unsigned torn_erases;
  int unsigned busy_erases;  // erases executing on a die now
  int unsigned busy_kind[16];  // programs executing now, by OOB kind of their first unit
  int unsigned hold_kind;  // programs whose first unit has this OOB kind wait, 0 for none
  int          hold_count;  // how many more programs hold_kind marks, negative for all
  bit          hold_release;  // let marked programs start
  int unsigned held_programs;
  longint unsigned ckpt_map_done[int unsigned];  // map segment -> cycle its copy reached flash
  int              watch_sb = -1;  // superblock whose entry is kept from each table copy on flash
  logic [127:0]    watch_sb_entries[$];  // its entries, oldest copy first
  bit          ckpt_on_flash[longint];  // {kind, index} of every item with a copy on flash since format

  // From a cut until the model is restored after the mount, the model is not
  // a reference: ring records and erases are not checked against it
  bit          model_stale;

  // GC programs that finish while the model is stale, replayed into it once it
  // is restored, because their RELOC records are applied only after the restore
  typedef struct {
    int      map_idx;
    int      ppa;
    int      src_ppa;
    int      uniform;
    longint  word;
  } stale_gc_program_t;
  stale_gc_program_t stale_gc_programs[$];
  longint unsigned gc_unit_cycle[int unsigned];  // map index -> cycle its last GC copy reached flash
  int unsigned journal_units_done;

  // Generation that each map record installed, per map index in sequence
  // order, for the replay check after a cut (-1 for a LOST record)
  typedef struct {
    int unsigned seq;
    int          gen;
  } rec_gen_t;
  rec_gen_t    rec_gens[int unsigned][$];

  // Host reads: the PPA that each host buffer unit was read from
  bit          record_read_ppa;
  int unsigned host_read_ppa[longint unsigned];

  // m_axi observations: descriptor fetches, completions, journal records
  longint unsigned desc_last_beat[RingEntries];
  longint unsigned cq_write_cycles[$];
  int unsigned     cq_write_slot[$];
  longint unsigned jrnl_records;
  int unsigned     jrnl_seq_of[longint];  // {typ, map_idx, loc} -> journal sequence
  int unsigned     jrnl_bad_slot;

  // Journal ring placement: unit in use, sequence at its slot 0, first PAD slot
  int              jrnl_unit;
  longint          jrnl_unit_base;
  int              jrnl_pad_from;
  longint          jrnl_last_seq;

  // Record written first at one watched ring address
  longint unsigned ring_watch_addr;
  bit              ring_watch_armed;
  bit              ring_watch_seen;
  logic [127:0]    ring_watch_data;

  // First cycle of each READ header on the die ports
  longint unsigned read_hdr_cycle[$];
  int unsigned     read_hdr_ppa[$];

  // Placement rules checked at the die ports
  int          part_sb_first[2] = '{-1, -1};
  int          part_sb_last[2] = '{-2, -2};
  int          meta_sb_first;
  int          meta_sb_last;
  bit          seq_seen[longint unsigned];  // write sequences of the units now on flash
  longint unsigned page_seqs[longint][$];  // page -> write sequences programmed there

  function automatic longint jrnl_key(int typ, int map_idx, int loc);
    return (longint'(typ) << 60) | (longint'(map_idx) << 30) | longint'(loc & 32'h3fff_ffff);
  endfunction

  // Journal history of every map index, from the ring writes, and the durable
  // pointer sampled by the top testbench, for the checkpoint check
  typedef struct {
    int unsigned seq;
    int unsigned value;
  } jrnl_hist_t;
  jrnl_hist_t  jrnl_hist[int][$];
  int unsigned tb_jrnl_durable;
  int unsigned ckpt_map_checked;
  int unsigned ckpt_entries_checked;
  int unsigned ckpt_sbt_checked;
  bit          ckpt_sbt_trusted = 1;

  function automatic void jrnl_ring_reset();
    jrnl_hist.delete();
    jrnl_unit = -1;
    jrnl_unit_base = 0;
    jrnl_pad_from = 256;
    jrnl_last_seq = -1;
  endfunction

  // Check one record write against the ring layout. The four 4 KiB units are
  // used in turn, each holds consecutive sequences from its slot 0, and PAD
  // records are all zero and take no sequence, so a unit opened after a
  // padded one starts with the sequence that follows the last record.
  function automatic void jrnl_check_slot(jrec_t rec, int slot);
    int unit = slot / 256;
    int index = slot % 256;
    longint seq = longint'(rec.seq);
    if (rec.typ == JrPad) begin
      if (rec != '0) begin
        jrnl_bad_slot++;
        tb_rule("journal_slot", $sformatf("PAD record at slot %0d is not all zero: %h", slot, rec));
      end
      if (unit == jrnl_unit && index < jrnl_pad_from) jrnl_pad_from = index;
      return;
    end

    // open the next unit of the ring
    if (unit != jrnl_unit) begin
      if (jrnl_unit >= 0 && unit != (jrnl_unit + 1) % 4) begin
        jrnl_bad_slot++;
        tb_rule("journal_slot", $sformatf("journal record seq %0d opens ring unit %0d after unit %0d", seq, unit,
                                          jrnl_unit));
      end
      if (jrnl_last_seq >= 0 && seq - index != jrnl_last_seq + 1) begin
        jrnl_bad_slot++;
        tb_rule("journal_slot", $sformatf("journal record seq %0d at slot %0d of ring unit %0d, unit should start at seq %0d",
                                          seq, index, unit, jrnl_last_seq + 1));
      end
      jrnl_unit = unit;
      jrnl_unit_base = seq - index;
      jrnl_pad_from = 256;
    end else if (seq != jrnl_unit_base + index) begin
      jrnl_bad_slot++;
      tb_rule("journal_slot", $sformatf("journal record seq %0d at slot %0d of ring unit %0d, expected seq %0d", seq,
                                        index, unit, jrnl_unit_base + index));
    end
    if (index >= jrnl_pad_from) begin
      jrnl_bad_slot++;
      tb_rule("journal_slot", $sformatf("journal record seq %0d at slot %0d of ring unit %0d follows a PAD at slot %0d",
                                        seq, index, unit, jrnl_pad_from));
    end
    if (seq > jrnl_last_seq) jrnl_last_seq = seq;
  endfunction

  // DRAM write beats on m_axi, one 16-byte word at a time
  function automatic void mon_m_axi_write(longint unsigned addr, logic [127:0] data, logic [15:0] strb);
    if (ring_watch_armed && !ring_watch_seen && addr == ring_watch_addr && strb == 16'hffff) begin
      ring_watch_seen = 1;
      ring_watch_data = data;
    end
    if (addr >= JournalRing && addr < JournalRing + 16384 && strb == 16'hffff && !model_stale) begin
      jrec_t rec = jrec_t'(data);
      int slot = int'((addr - JournalRing) >> 4);
      jrnl_records++;
      jrnl_check_slot(rec, slot);
      if (rec.typ != JrPad)
        void'(mdl_jrec(int'(rec.typ), int'(rec.seq), int'(rec.map_idx),
                       int'({rec.old_loc.valid, 1'b0, rec.old_loc.ppa}),
                       int'({rec.new_loc.valid, 1'b0, rec.new_loc.ppa})));
      if (rec.typ == JrHost && rec.new_loc.valid)
        jrnl_seq_of[jrnl_key(JrHost, int'(rec.map_idx), int'(rec.new_loc.ppa))] = rec.seq;
      else if (rec.typ == JrTrim)
        jrnl_seq_of[jrnl_key(JrTrim, int'(rec.map_idx), int'(rec.old_loc.ppa))] = rec.seq;
      if (rec.typ inside {JrHost, JrReloc, JrTrim, JrLost})
        rec_gens[int'(rec.map_idx)].push_back('{rec.seq, rec.typ == JrLost ? -1 :
                                                (rec.new_loc.valid ? mdl_phys_gen(int'(rec.new_loc.ppa)) : 0)});
      if (rec.typ inside {JrHost, JrReloc, JrTrim})
        jrnl_hist[int'(rec.map_idx)].push_back('{rec.seq, rec.new_loc.valid ? (32'h8000_0000 | 32'(rec.new_loc.ppa)) : 0});
      if (rec.typ == JrLost) jrnl_hist[int'(rec.map_idx)].push_back('{rec.seq, 32'h4000_0000});
    end
    if (addr >= CqBase && addr < CqBase + 16 * RingEntries) begin
      cq_write_cycles.push_back(cycle);
      cq_write_slot.push_back(int'((addr - CqBase) >> 4));
    end
  endfunction

  // A programmed superblock table segment with label J holds, for every data
  // superblock, exactly its count after all records below J
  function automatic void ckpt_check_sbt(oob_t oob, longint unsigned addr);
    int unsigned label = oob.word;
    int compared = 0;

    // Skip segments written between a mount's start and the restore of the models,
    // because the model still holds records that the cut or reset lost
    if (!ckpt_sbt_trusted) return;
    for (int i = 0; i < 256; i++) begin
      int sb = int'(oob.index) * 256 + i;
      bit [127:0] word;
      sb_entry_t entry;
      int expected;
      if (!is_data_block(sb)) continue;
      expected = mdl_sbt_count_at(sb, int'(label));
      if (expected < 0) continue;
      tb_dram_rd128(longint'(addr) + 16 * i, word);
      entry = sb_entry_t'(word[$bits(sb_entry_t)-1:0]);
      compared++;
      if (int'(entry.count) != expected)
        tb_error($sformatf("superblock table segment %0d label %0d: superblock %0d has count %0d, the journal gives %0d",
                           oob.index, label, sb, entry.count, expected));
    end
    if (compared != 0) ckpt_sbt_checked++;
  endfunction

  // A programmed map segment with label J holds, for every entry, its value
  // after all records below J, or the value of a later record that is durable
  function automatic void ckpt_check_unit(oob_t oob, longint unsigned addr);
    int unsigned label;
    if (oob.kind == OobCkptSbt) begin
      ckpt_check_sbt(oob, addr);
      return;
    end
    if (oob.kind != OobCkptMap) return;
    label = oob.word;
    for (int i = 0; i < 1024; i++) begin
      int idx = int'(oob.index) * 1024 + i;
      int unsigned value;
      int unsigned expected;
      bit ok;
      if (!jrnl_hist.exists(idx)) continue;
      value = tb_dram_rd32(addr + 4 * i);
      expected = 0;
      foreach (jrnl_hist[idx][k]) if (jrnl_hist[idx][k].seq < label) expected = jrnl_hist[idx][k].value;
      ok = (value == expected);
      foreach (jrnl_hist[idx][k])
        if (jrnl_hist[idx][k].seq >= label && jrnl_hist[idx][k].value == value && jrnl_hist[idx][k].seq < tb_jrnl_durable)
          ok = 1;
      ckpt_entries_checked++;
      if (!ok)
        tb_error($sformatf("map segment %0d label %0d: entry %0d is %h, expected %h or a durable later value (durable %0d)",
                           oob.index, label, idx, value, expected, tb_jrnl_durable));
    end
    ckpt_map_checked++;
  endfunction

  // Read beat accepted on m_axi: the second half of a descriptor ends its fetch
  function automatic void mon_m_axi_read(longint unsigned addr);
    if (addr >= SqBase && addr < SqBase + SqEntryBytes * RingEntries && addr % SqEntryBytes == 16) begin
      desc_last_beat[(addr - SqBase) / SqEntryBytes] = cycle;
      desc_fetches[(addr - SqBase) / SqEntryBytes].push_back(cycle);
    end
  endfunction

  function automatic int block_key(int ch, int die, int plane, int block);
    return ((ch * 4 + die) * 2 + plane) * 2048 + block;
  endfunction

  function automatic longint page_key(int ch, int die, int plane, int block, int page);
    return longint'(block_key(ch, die, plane, block)) * 2048 + page;
  endfunction

  function automatic int unsigned make_ppa(int block, int page, int ch, int die, int plane, int unit);
    return (block << 19) | (page << 8) | (ch << 5) | (die << 3) | (plane << 2) | unit;
  endfunction

  // Reset every knob and store before a test
  function automatic void knobs_default();
    dram_lat_min = 40;
    dram_lat_max = 100;
    dram_ready_pct = 70;
    dram_valid_pct = 80;
    die_ready_pct = 80;
    die_valid_pct = 80;
    t_read = 300;
    t_prog = 1500;
    t_prog_max = 0;
    class_fails = '{default: 0};
    t_erase = 2000;
    ecc_retry_permille = 0;
    ecc_never_permille = 0;
    prog_fail_permille = 0;
    prog_fail_kind = 0;
    prog_fail_one_die = 0;
    sb_die_lost.delete();
    erase_fail_permille = 0;
    strict_all = 0;
    victim_strict = 0;
    space_rules_strict = 0;
    hold_gc_programs = 0;
    hold_kind = 0;
    hold_count = 0;
    hold_release = 0;
    fail_program_block = -1;
    fail_program_skip = 0;
    fail_program_ckpt = 0;
    fail_program_hold = 0;
    fail_then_data = 0;
    fail_data_ch = -1;
    fail_data_left = 0;
    fail_held_ch = -1;
    fail_erase_block = -1;
    fail_erase_left = 0;
    fail_meta_channel = -1;
    fail_meta_taken.delete();
    foreach (class_programs[k]) begin
      class_programs[k] = 0;
      class_fail_at[k].delete();
    end
    retired_block.delete();
    delay_rsp_block = -1;
    strict_rule.delete();
    factory_bad.delete();
    forced_ecc.delete();
    forced_data_only.delete();
  endfunction

endpackage
