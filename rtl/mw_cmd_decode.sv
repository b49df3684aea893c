// Descriptor decode

module mw_cmd_decode
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Decode stage
    input logic                         head_valid_i,
    input logic      [AxiDataWidth-1:0] head_i,
    input logic                         ds_valid_i,
    input logic      [    TagWidth-1:0] ds_tag_i,
    input sq_entry_t                    ds_desc_i,
    input logic      [   AddrWidth-1:0] ds_lookup_addr_i,

    // Context word stored with the descriptor
    output cmd_ctx_t ctx_o,

    // Write pointers, raised by a mount
    output logic [       1:0][LbaWidth:0] part_wptr_o,
    input  logic                          wptr_raise_i,
    input  logic                          wptr_raise_part_i,
    input  logic [LbaWidth:0]             wptr_raise_value_i,

    // READ for the read stage, in the decode cycle
    output logic                      read_valid_o,
    output logic [      TagWidth-1:0] read_tag_o,
    output logic [UnitCountWidth-1:0] read_units_o,
    output logic [UnitCountWidth-1:0] read_lookups_o,
    output logic [     AddrWidth-1:0] read_lookup_addr_o,
    output logic [    AddrWidth-13:0] read_buf_unit_o,

    // Decoded command, one cycle later
    output logic                         dec_valid_o,
    output logic    [      TagWidth-1:0] dec_tag_o,
    output status_e                      dec_status_o,
    output logic                         dec_read_o,
    output logic                         dec_write_o,
    output logic                         dec_trim_o,
    output logic                         dec_flush_o,
    output logic                         dec_part_o,
    output logic    [      LbaWidth-1:0] dec_lba_o,
    output logic    [UnitCountWidth-1:0] dec_units_o
);

  `include "mw_assert.svh"

  localparam logic [31:0] MaxUnits = 32'd65536;

  logic [1:0][LbaWidth:0] wptr_q;

  // Check the first beat when it arrives. The read stage takes a READ in the
  // cycle of its second beat, so only the checks of that beat may lie between
  // the R channel and the lookup request.
  sq_entry_t head;
  part_cfg_t head_cfg;
  logic [LbaWidth:0] head_wptr;
  logic [32:0] head_end;
  logic head_part_off;
  logic head_past_capacity;
  logic head_seq_part;
  logic head_read_clean;
  logic [32:0] head_below_wptr;
  logic [UnitCountWidth-1:0] head_lookups;

  assign head = sq_entry_t'({{AxiDataWidth{1'b0}}, head_i});
  assign head_cfg = cfg_i.part[head.part];
  assign head_wptr = wptr_q[head.part];
  assign head_end = {1'b0, head.lba} + {1'b0, head.units};
  assign head_part_off = !head_cfg.enable;
  assign head_past_capacity = (head_end > 33'(head_cfg.capacity));
  assign head_seq_part = (head_cfg.mode == ModeSeqAppend);

  assign head_read_clean = (head.opcode == OpcRead) && (head.reserved_0 == '0) &&
                           (head.reserved_1 == '0) && (head.reserved_2 == '0) && (head.hint != 2'd3) &&
                           (head.units != '0) && (head.units <= MaxUnits) &&
                           !head_part_off && !head_past_capacity;

  // Units below the write pointer take a lookup, the rest read as zeros
  assign head_below_wptr = 33'(head_wptr) - {1'b0, head.lba};

  always_comb begin
    head_lookups = head.units[UnitCountWidth-1:0];
    if (head_seq_part) begin
      if (head_below_wptr[32] || (head_below_wptr == '0)) begin
        head_lookups = '0;
      end else if (head_below_wptr < {1'b0, head.units}) begin
        head_lookups = head_below_wptr[UnitCountWidth-1:0];
      end
    end
  end

  logic part_off_q;
  logic past_capacity_q;
  logic seq_part_q;
  logic read_clean_q;
  logic [UnitCountWidth-1:0] lookups_q;

  always_ff @(posedge clk_i) begin
    if (head_valid_i) begin
      part_off_q      <= head_part_off;
      past_capacity_q <= head_past_capacity;
      seq_part_q      <= head_seq_part;
      read_clean_q    <= head_read_clean;
      lookups_q       <= head_lookups;
    end
  end

  sq_entry_t desc;
  logic [LbaWidth:0] wptr;
  logic is_read;
  logic is_write;
  logic is_trim;
  logic is_flush;
  logic has_range;
  logic has_buffer;
  logic seq_part;

  assign desc       = ds_desc_i;
  assign wptr       = wptr_q[desc.part];
  assign seq_part   = seq_part_q;

  assign is_write   = (desc.opcode == OpcWrite);
  assign is_read    = (desc.opcode == OpcRead);
  assign is_trim    = (desc.opcode == OpcTrim);
  assign is_flush   = (desc.opcode == OpcFlush);
  assign has_range  = is_read || is_write || is_trim;
  assign has_buffer = is_read || is_write;

  // Error checks in priority order
  logic bad_op;
  logic bad_field;
  logic bad_part;
  logic bad_range;
  logic bad_seq;
  status_e status;

  assign bad_op = !(is_read || is_write || is_trim || is_flush);

  assign bad_field = (desc.reserved_0 != '0) || (desc.reserved_1 != '0) ||
                     (desc.reserved_2 != '0) || (desc.reserved_3 != '0) ||
                     (desc.hint == 2'd3) ||
                     (has_range && ((desc.units == '0) || (desc.units > MaxUnits))) ||
                     (has_buffer && ((desc.buf_addr[11:0] != '0) ||
                                     (desc.buf_addr[63:AddrWidth] != '0))) ||
                     (is_flush && (desc.part || (desc.lba != '0) || (desc.units != '0)));

  assign bad_part = has_range && part_off_q;
  assign bad_range = has_range && past_capacity_q;
  assign bad_seq = is_write && seq_part && ({1'b0, desc.lba} != 33'(wptr));

  always_comb begin
    if (bad_op) begin
      status = StInvalidOp;
    end else if (bad_field) begin
      status = StInvalidField;
    end else if (bad_part) begin
      status = StPartDisabled;
    end else if (bad_range) begin
      status = StLbaRange;
    end else if (bad_seq) begin
      status = StSeqError;
    end else begin
      status = StSuccess;
    end
  end

  // Advance the write pointer at decode
  logic ok;

  assign ok = ds_valid_i && (status == StSuccess);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
    end else if (wptr_raise_i) begin
      if (wptr_raise_value_i > wptr_q[wptr_raise_part_i]) begin
        wptr_q[wptr_raise_part_i] <= wptr_raise_value_i;
      end
    end else if (ok && is_write && seq_part) begin
      wptr_q[desc.part] <= wptr + (LbaWidth + 1)'(desc.units[UnitCountWidth-1:0]);
    end
  end

  // Build the context word
  always_comb begin
    ctx_o.cid      = desc.cid;
    ctx_o.status   = status;
    ctx_o.part     = desc.part;
    ctx_o.hint     = desc.hint;
    ctx_o.lba      = desc.lba[LbaWidth-1:0];
    ctx_o.units    = desc.units[UnitCountWidth-1:0];
    ctx_o.lookups  = lookups_q;
    ctx_o.buf_unit = desc.buf_addr[AddrWidth-1:12];
  end

  // Hand a READ to the read stage at once, with the second beat's checks alone
  logic tail_clean;

  assign tail_clean = (desc.reserved_3 == '0) && (desc.buf_addr[11:0] == '0) &&
                      (desc.buf_addr[63:AddrWidth] == '0);

  assign read_valid_o = ds_valid_i && read_clean_q && tail_clean;
  assign read_tag_o = ds_tag_i;
  assign read_units_o = desc.units[UnitCountWidth-1:0];
  assign read_lookups_o = lookups_q;
  assign read_lookup_addr_o = ds_lookup_addr_i;
  assign read_buf_unit_o = desc.buf_addr[AddrWidth-1:12];

  // Register the command for the tag table and the write and flush stages
  logic dec_valid_q;
  logic [TagWidth-1:0] dec_tag_q;
  status_e dec_status_q;
  logic dec_read_q;
  logic dec_write_q;
  logic dec_trim_q;
  logic dec_flush_q;
  logic dec_part_q;
  logic [LbaWidth-1:0] dec_lba_q;
  logic [UnitCountWidth-1:0] dec_units_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_read_q  <= 1'b0;
      dec_write_q <= 1'b0;
      dec_trim_q  <= 1'b0;
      dec_flush_q <= 1'b0;
    end else begin
      dec_valid_q <= ds_valid_i;
      dec_read_q  <= ok && is_read;
      dec_write_q <= ok && is_write;
      dec_trim_q  <= ok && is_trim;
      dec_flush_q <= ok && is_flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ds_valid_i) begin
      dec_tag_q    <= ds_tag_i;
      dec_status_q <= status;
      dec_part_q   <= desc.part;
      dec_lba_q    <= desc.lba[LbaWidth-1:0];
      dec_units_q  <= desc.units[UnitCountWidth-1:0];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, head, head_cfg, head_below_wptr};

  assign part_wptr_o   = wptr_q;

  assign dec_valid_o   = dec_valid_q;
  assign dec_tag_o     = dec_tag_q;
  assign dec_status_o  = dec_status_q;
  assign dec_read_o    = dec_read_q;
  assign dec_write_o   = dec_write_q;
  assign dec_trim_o    = dec_trim_q;
  assign dec_flush_o   = dec_flush_q;
  assign dec_part_o    = dec_part_q;
  assign dec_lba_o     = dec_lba_q;
  assign dec_units_o   = dec_units_q;

  `MW_ASSERT_KNOWN(DecodeValidKnown, ds_valid_i)
  `MW_ASSERT(LookupsWithinUnits, (ok && is_read) |-> (lookups_q <= desc.units[UnitCountWidth-1:0]))
  `MW_ASSERT(EarlyReadMatchesDecode, read_valid_o == (ok && is_read))
  `MW_ASSERT(NoRaiseInsideDescriptor, wptr_raise_i |-> !(head_valid_i || ds_valid_i))
  `MW_ASSERT(
      AcceptedRangeFits,
      (ok && has_range) |-> (({1'b0, desc.lba} + {1'b0, desc.units}) <= 33'(cfg_i.part[desc.part].capacity)))

endmodule
