// Checkpoint table copies against the journal

// Journal record types
localparam int RecHost = 1;
localparam int RecReloc = 2;
localparam int RecTrim = 3;
localparam int RecLost = 4;
localparam int RecSbOpen = 5;
localparam int RecSbClose = 6;
localparam int RecSbErase = 7;
localparam int RecSbBad = 8;
localparam int RecEpoch = 9;

localparam int TableBlocks = 2048;

// Records that reached the die ports in journal units, by sequence
typedef struct {
  bit [127:0]  word;
  int unsigned epoch;
  bit          present;
} table_record_t;

// State of a data superblock entry after the records below a label. The
// records leave the erase count and close sequence of a BAD superblock open
// (-1), and the close sequence of a superblock that was not closed since its
// erase.
typedef struct {
  int          state;
  int          count;
  int          erase_count;
  int          capacity;
  int          part;
  int          owner;
  longint      close_seq;
  logic [63:0] good;
  longint      last_event;  // sequence of the last superblock record applied, -1 for none
} table_entry_t;

// A superblock table segment or the partition state as the die port took it
typedef struct {
  int              kind;
  int unsigned     index;
  int unsigned     label;
  bit [127:0]      words[256];
  bit              wanted[256];
} table_copy_t;

// Configuration seen on the register port
int          table_channels;
int          table_dies;
int          table_planes;
bit          table_pslc;
int          table_pages_tlc;
int          table_pages_pslc;
int          table_min_members;
bit          table_part_enable[2];
bit          table_part_seq[2];
int          table_part_first[2];
int          table_part_last[2];
int unsigned table_part_map_base[2];
logic [63:0] table_bbt_bad[int];  // block -> members marked bad through BBT_ENTRY since reset
logic [11:0] table_reg_addr;
logic [31:0] table_reg_data;

// Format in progress: its erase failures, until the base state is taken at
// the format's first superblock table copy
bit          table_format_open;
bit          table_base_pending = 1;
bit          table_format_failed[int];
int          table_erase_tag_block[MaxChannels][1 << DieTagWidth];
die_op_e     table_tag_op[MaxChannels][1 << DieTagWidth];

table_record_t   table_records[$];
int unsigned     table_contiguous;  // every record below this one has been seen
int unsigned     table_applied;  // table_now holds the records below this one
bit              table_tracked[TableBlocks];
table_entry_t    table_base[TableBlocks];
table_entry_t    table_now[TableBlocks];
longint          table_wptr_low[2];  // PART_WPTR floor from the HOST records of a SEQ_APPEND partition
table_copy_t     table_pending[$];
die_req_t        table_owed_hdr[MaxChannels][$];
int              table_owed_left[MaxChannels][$];

// Results, also read by the tests
int unsigned     table_sbt_checked;
int unsigned     table_part_checked;
int unsigned     table_entries_checked;
int unsigned     table_mismatches;
int unsigned     table_unjudged;
int unsigned     table_erase_records;
int unsigned     table_journal_units;
int unsigned     table_near_events;  // table copies with a superblock record within four sequences of the label

string table_state_names[8] = '{"FREE", "OPEN", "CLOSED", "VICTIM", "RETIRING", "BAD", "SET_ASIDE", "7"};

function automatic int table_pages();
  return table_pslc ? table_pages_pslc : table_pages_tlc;
endfunction

function automatic bit table_data_block(int block);
  for (int p = 0; p < 2; p++)
    if (table_part_enable[p] && block >= table_part_first[p] && block <= table_part_last[p]) return 1;
  return 0;
endfunction

function automatic logic [63:0] table_members();
  logic [63:0] mask = '0;
  for (int ch = 0; ch < table_channels; ch++)
    for (int d = 0; d < table_dies; d++)
      for (int p = 0; p < table_planes; p++) mask[ch * 8 + d * 2 + p] = 1'b1;
  return mask;
endfunction

function automatic void table_register_reset();
  table_channels = 8;
  table_dies = 4;
  table_planes = 2;
  table_pslc = 0;
  table_pages_tlc = 2048;
  table_pages_pslc = 2048;
  table_min_members = 2;
  table_part_enable = '{0, 0};
  table_part_seq = '{0, 0};
  table_part_first = '{0, 0};
  table_part_last = '{0, 0};
  table_part_map_base = '{0, 0};
  table_bbt_bad.delete();
  table_format_open = 0;
endfunction

// Forget the journal and the copies of the last format
function automatic void table_format_begin();
  table_unjudged += table_pending.size();
  table_pending.delete();
  table_records.delete();
  table_contiguous = 0;
  table_applied = 0;
  table_format_failed.delete();
  table_format_open = 1;
  table_base_pending = 1;
  table_tracked = '{default: 0};
endfunction

function automatic void table_register_write(logic [11:0] addr, logic [31:0] data);
  for (int p = 0; p < 2; p++) begin
    if (addr == RegPartCfg + PartStride * p) begin
      table_part_enable[p] = data[0];
      table_part_seq[p] = data[1];
    end
    if (addr == RegPartSb + PartStride * p) begin
      table_part_first[p] = int'(data[10:0]);
      table_part_last[p] = int'(data[26:16]);
    end
    if (addr == RegPartMapBase + PartStride * p) table_part_map_base[p] = data[29:0];
  end
  case (addr)
    RegGeometry: begin
      table_channels = int'(data[3:0]);
      table_dies = int'(data[6:4]);
      table_planes = int'(data[9:8]);
      table_pslc = data[12];
    end
    RegPages: begin
      table_pages_tlc = int'(data[11:0]);
      table_pages_pslc = int'(data[27:16]);
    end
    RegMinMembers: table_min_members = int'(data[6:0]);
    RegBbtEntry: begin
      int block = int'(data[10:0]);
      if (!table_bbt_bad.exists(block)) table_bbt_bad[block] = '0;
      table_bbt_bad[block][data[21:16]] = data[31];
    end
    RegCtrl: if (data[CtrlEnable] && data[CtrlFormat]) table_format_begin();
    default: ;
  endcase
endfunction

// The format leaves every data superblock FREE with erase count 1, or BAD
// below MIN_MEMBERS or after a failed erase of any member
function automatic void table_take_base();
  logic [63:0] members = table_members();
  for (int sb = 0; sb < TableBlocks; sb++) begin
    table_entry_t e;
    table_tracked[sb] = table_data_block(sb);
    if (!table_tracked[sb]) continue;
    e.good = members & ~(table_bbt_bad.exists(sb) ? table_bbt_bad[sb] : 64'd0);
    e.state = ($countones(e.good) < table_min_members || table_format_failed.exists(sb)) ? int'(SbBad) : int'(SbFree);
    e.count = 0;
    e.erase_count = e.state == int'(SbFree) ? 1 : -1;
    e.capacity = 0;
    e.part = 0;
    e.owner = 0;
    e.close_seq = -1;
    e.last_event = -1;
    table_base[sb] = e;
  end
  table_now = table_base;
  table_applied = 0;
  table_wptr_low = '{0, 0};
  table_base_pending = 0;
  table_format_open = 0;
endfunction

function automatic void table_restart();
  table_now = table_base;
  table_applied = 0;
  table_wptr_low = '{0, 0};
endfunction

// Apply one record to the superblock entries and the write pointer floors
function automatic void table_apply(bit [127:0] w, int unsigned seq);
  int typ = int'(w[127:124]);
  bit [29:0] map_idx = w[91:62];
  bit [29:0] old_ppa = w[60:31];
  bit [29:0] new_ppa = w[29:0];
  int sb = int'(map_idx[10:0]);
  case (typ)
    RecHost, RecReloc, RecTrim, RecLost: begin
      int old_sb = int'(old_ppa[29:19]);
      int new_sb = int'(new_ppa[29:19]);
      if (w[61] && table_tracked[old_sb]) table_now[old_sb].count--;
      if (w[30] && table_tracked[new_sb]) table_now[new_sb].count++;
      if (typ == RecHost && w[30])
        for (int p = 0; p < 2; p++)
          if (table_part_seq[p] && new_sb >= table_part_first[p] && new_sb <= table_part_last[p] &&
              longint'(map_idx) - longint'(table_part_map_base[p]) + 1 > table_wptr_low[p])
            table_wptr_low[p] = longint'(map_idx) - longint'(table_part_map_base[p]) + 1;
    end
    RecSbOpen: if (table_tracked[sb]) begin
      table_now[sb].last_event = seq;
      table_now[sb].state = int'(SbOpen);
      table_now[sb].owner = int'(map_idx[13:11]);
      table_now[sb].part = int'(map_idx[14]);
      table_now[sb].capacity = ($countones(table_now[sb].good) - 1) * table_pages() * 4;
    end
    RecSbClose: if (table_tracked[sb]) begin
      table_now[sb].last_event = seq;
      table_now[sb].state = map_idx[15] ? int'(SbRetiring) : int'(SbClosed);
      table_now[sb].close_seq = longint'({old_ppa[17:0], new_ppa});
    end
    RecSbErase: if (table_tracked[sb]) begin
      table_now[sb].last_event = seq;
      table_now[sb].state = int'(SbFree);
      table_now[sb].erase_count = int'(w[15:0]);
      table_now[sb].close_seq = -1;
    end
    RecSbBad: begin
      sb = int'(new_ppa[29:19]);
      if (table_tracked[sb]) begin
        table_now[sb].last_event = seq;
        table_now[sb].good[{new_ppa[7:5], new_ppa[4:3], new_ppa[2]}] = 1'b0;
        if (!map_idx[15] && $countones(table_now[sb].good) < table_min_members) begin
          table_now[sb].state = int'(SbBad);
          table_now[sb].erase_count = -1;
          table_now[sb].close_seq = -1;
        end
      end
    end
    default: ;
  endcase
endfunction

// Bring table_now to the records below label, from the base when it is already past it
function automatic void table_advance(int unsigned label);
  if (label < table_applied) table_restart();
  while (table_applied < label) begin
    table_apply(table_records[table_applied].word, table_applied);
    table_applied++;
  end
endfunction

// Store the records of one journal unit. An EPOCH record at G starts a mount's
// journal, so records of older epochs from G on were beyond the mount's gap.
function automatic void table_take_journal(die_unit_t u);
  int unsigned epoch = {u.oob.aux[15:8], u.oob.epoch};
  table_journal_units++;
  for (int slot = 0; slot < 256; slot++) begin
    bit [127:0] w;
    int unsigned seq;
    tb_dram_rd128(longint'(u.addr) + 16 * slot, w);
    if (w[127:124] == 0) break;
    seq = w[123:92];
    if (slot == 0 && seq != u.oob.word)
      tb_rule("ckpt_table", $sformatf("journal unit of ring unit %0d: first record %0d, OOB word %0d", u.oob.index,
                                      seq, u.oob.word));
    if (int'(w[127:124]) == RecEpoch) begin
      for (int unsigned s = seq + 1; s < table_records.size(); s++)
        if (table_records[s].present && table_records[s].epoch != epoch) table_records[s].present = 0;
      if (table_contiguous > seq) table_contiguous = seq;
      if (table_applied > seq) table_restart();
    end
    while (table_records.size() <= seq) table_records.push_back('{'0, 0, 0});
    if (int'(w[127:124]) == RecSbErase && !(table_records[seq].present && table_records[seq].word == w))
      table_erase_records++;
    table_records[seq] = '{w, epoch, 1};
  end
  while (table_contiguous < table_records.size() && table_records[table_contiguous].present) table_contiguous++;
endfunction

function automatic void table_take_copy(die_unit_t u);
  table_copy_t copy;
  copy.kind = int'(u.oob.kind);
  copy.index = u.oob.index;
  copy.label = u.oob.word;
  if (u.oob.kind == OobCkptSbt && table_base_pending) table_take_base();
  if (table_base_pending) return;
  for (int i = 0; i < 256; i++) begin
    int sb = int'(copy.index) * 256 + i;
    copy.wanted[i] = u.oob.kind == OobCkptPart ? i == 0 : sb < TableBlocks && table_tracked[sb];
    if (copy.wanted[i]) tb_dram_rd128(longint'(u.addr) + 16 * i, copy.words[i]);
  end
  table_pending.push_back(copy);
endfunction

// The superblock records around the label, for the report
function automatic string table_record_name(int unsigned seq);
  string names[10] = '{"PAD", "HOST", "RELOC", "TRIM", "LOST", "SB_OPEN", "SB_CLOSE", "SB_ERASE", "SB_BAD", "EPOCH"};
  bit [127:0] w = table_records[seq].word;
  int typ = int'(w[127:124]);
  string text = $sformatf("%0d %s", seq, typ < 10 ? names[typ] : "?");
  if (typ == RecSbErase) text = {text, $sformatf(" with erase count %0d", w[15:0])};
  if (typ == RecSbClose) text = {text, $sformatf(" with close sequence %0d", {w[48:31], w[29:0]})};
  if (typ == RecSbClose && w[77]) text = {text, " as RETIRING"};
  return text;
endfunction

function automatic string table_around(int sb, int unsigned label);
  string text = "";
  if (table_now[sb].last_event >= 0)
    text = {", last superblock record below the label ", table_record_name(32'(table_now[sb].last_event))};
  for (int unsigned s = label; s < table_records.size() && s < label + 4096; s++) begin
    bit [127:0] w = table_records[s].word;
    int typ = int'(w[127:124]);
    if (!table_records[s].present || typ < RecSbOpen || typ > RecSbBad) continue;
    if ((typ == RecSbBad ? int'(w[29:19]) : int'(w[72:62])) != sb) continue;
    return {text, ", next ", table_record_name(s)};
  end
  return text;
endfunction

function automatic void table_mismatch(table_copy_t copy, int sb, string field, longint seen, longint expected);
  table_mismatches++;
  tb_rule("ckpt_table", $sformatf("superblock table segment %0d label %0d: superblock %0d %s is %0d in the copy, %0d after the records below the label%s",
                                  copy.index, copy.label, sb, field, seen, expected, table_around(sb, copy.label)));
endfunction

function automatic void table_mismatch_state(table_copy_t copy, int sb, int seen, int expected);
  table_mismatches++;
  tb_rule("ckpt_table", $sformatf("superblock table segment %0d label %0d: superblock %0d state is %s in the copy, %s after the records below the label%s",
                                  copy.index, copy.label, sb, table_state_names[seen], table_state_names[expected],
                                  table_around(sb, copy.label)));
endfunction

// Compare what the records decide at the label. Counts are exact there too,
// because the update pipeline stays held through the copy. GC marks VICTIM and
// SET_ASIDE without a record, so those stand for CLOSED or RETIRING, and a VICTIM
// has bit 111 set exactly when it stands for RETIRING. Capacity, partition and
// owner are set by SB_OPEN and the close sequence by SB_CLOSE.
function automatic void table_judge_sbt(table_copy_t copy);
  for (int i = 0; i < 256; i++) begin
    bit [127:0] w = copy.words[i];
    int sb = int'(copy.index) * 256 + i;
    table_entry_t e;
    int state;
    bit state_ok;
    bit marked;
    if (!copy.wanted[i]) continue;
    e = table_now[sb];
    state = int'(w[54:52]);
    table_entries_checked++;
    if (e.state == int'(SbClosed) || e.state == int'(SbRetiring))
      state_ok = state == e.state || state == int'(SbVictim) || state == int'(SbSetAside);
    else state_ok = state == e.state;
    if (!state_ok) table_mismatch_state(copy, sb, state, e.state);
    marked = state == int'(SbVictim) && e.state == int'(SbRetiring);
    if (state_ok && w[111] != marked)
      table_mismatch(copy, sb, "RETIRING mark of a victim", longint'(w[111]), longint'(marked));
    if (int'(w[110:91]) != e.count) table_mismatch(copy, sb, "count", longint'(w[110:91]), longint'(e.count));
    if (e.erase_count >= 0 && int'(w[70:55]) != e.erase_count)
      table_mismatch(copy, sb, "erase count", longint'(w[70:55]), longint'(e.erase_count));

    // Leave out the fields of the state when the state itself is wrong
    if (!state_ok) continue;
    if (e.state inside {int'(SbOpen), int'(SbClosed), int'(SbRetiring)}) begin
      if (int'(w[90:71]) != e.capacity)
        table_mismatch(copy, sb, "capacity", longint'(w[90:71]), longint'(e.capacity));
      if (int'(w[51]) != e.part) table_mismatch(copy, sb, "partition", longint'(w[51]), longint'(e.part));
      if (int'(w[50:48]) != e.owner) table_mismatch(copy, sb, "owner", longint'(w[50:48]), longint'(e.owner));
    end
    if (e.close_seq >= 0 && longint'(w[47:0]) != e.close_seq)
      table_mismatch(copy, sb, "close sequence", longint'(w[47:0]), e.close_seq);
  end
  table_sbt_checked++;
endfunction

// PART_WPTR is advanced at decode, ahead of the records, so the records give only its floor
function automatic void table_judge_part(table_copy_t copy);
  longint wptr[2];
  wptr[0] = longint'(copy.words[0][30:0]);
  wptr[1] = longint'(copy.words[0][61:31]);
  for (int p = 0; p < 2; p++)
    if (table_part_enable[p] && table_part_seq[p] && wptr[p] < table_wptr_low[p]) begin
      table_mismatches++;
      tb_rule("ckpt_table", $sformatf("partition state label %0d: PART_WPTR[%0d] is %0d in the copy, below %0d from the HOST records below the label",
                                      copy.label, p, wptr[p], table_wptr_low[p]));
    end
  table_part_checked++;
endfunction

// A superblock record close to the label is what the hold of the copy must keep apart
function automatic bit table_event_near(int unsigned label);
  for (int unsigned s = label < 4 ? 0 : label - 4; s < label + 4 && s < table_records.size(); s++)
    if (table_records[s].present && int'(table_records[s].word[127:124]) inside {[RecSbOpen : RecSbBad]}) return 1;
  return 0;
endfunction

// Judge the copies whose records have all been seen, lowest label first
function automatic void table_judge_pending();
  while (table_pending.size() != 0) begin
    int first = 0;
    table_copy_t copy;
    foreach (table_pending[i]) if (table_pending[i].label < table_pending[first].label) first = i;
    if (table_pending[first].label > table_contiguous) return;
    copy = table_pending[first];
    table_pending.delete(first);
    table_advance(copy.label);
    if (copy.kind == int'(OobCkptSbt)) begin
      if (table_event_near(copy.label)) table_near_events++;
      table_judge_sbt(copy);
    end else begin
      table_judge_part(copy);
    end
  end
endfunction

// Die units, one header and its unit beats in order on each channel
function automatic void table_unit(die_req_t h, die_unit_t u);
  if (h.op != DieProgram) return;
  if (u.oob.kind == OobJournal) table_take_journal(u);
  else if (u.oob.kind == OobCkptSbt || u.oob.kind == OobCkptPart) table_take_copy(u);
endfunction

always @(posedge clk) begin
  if (!hif.rst_n) begin
    table_register_reset();
    foreach (table_owed_hdr[c]) begin
      table_owed_hdr[c].delete();
      table_owed_left[c].delete();
    end
  end else begin
    if (hif.axil_req.aw_valid && hif.axil_rsp.aw_ready) table_reg_addr = hif.axil_req.aw_addr;
    if (hif.axil_req.w_valid && hif.axil_rsp.w_ready) table_reg_data = hif.axil_req.w_data;
    if (hif.axil_rsp.b_valid && hif.axil_req.b_ready && hif.axil_rsp.b_resp == 2'b00)
      table_register_write(table_reg_addr, table_reg_data);

    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) begin
        table_tag_op[c][die_req[c].tag] = die_req[c].op;
        table_erase_tag_block[c][die_req[c].tag] = int'(die_req[c].block);
        if (die_req[c].count != 0) table_unit(die_req[c], die_req[c].first);
        if (die_req[c].count > 1) begin
          table_owed_hdr[c].push_back(die_req[c]);
          table_owed_left[c].push_back(int'(die_req[c].count) - 1);
        end
      end
      if (die_unit_valid[c] && die_unit_ready[c] && table_owed_hdr[c].size() != 0) begin
        table_unit(table_owed_hdr[c][0], die_unit[c]);
        table_owed_left[c][0]--;
        if (table_owed_left[c][0] == 0) begin
          void'(table_owed_hdr[c].pop_front());
          void'(table_owed_left[c].pop_front());
        end
      end

      // Erase failures of the format make their data superblocks BAD
      if (die_rsp_valid[c] && die_rsp_ready[c] && table_format_open && table_tag_op[c][die_rsp[c].tag] == DieErase &&
          die_rsp[c].status != DieOk)
        table_format_failed[table_erase_tag_block[c][die_rsp[c].tag]] = 1;
    end
    table_judge_pending();
  end
end

final
  if (table_sbt_checked + table_part_checked + table_pending.size() != 0)
    $display("[%0d] checkpoint table check: %0d superblock table copies (%0d entries, %0d with a superblock record near the label) and %0d partition state copies judged against %0d journal units, %0d mismatches, %0d copies not judged",
             cycle, table_sbt_checked, table_entries_checked, table_near_events, table_part_checked,
             table_journal_units, table_mismatches, table_unjudged + table_pending.size());
