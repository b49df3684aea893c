// Descriptor decode

module mw_cmd_decode
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Decode stage
    input logic                      ds_valid_i,
    input logic      [ TagWidth-1:0] ds_tag_i,
    input sq_entry_t                 ds_desc_i,
    input logic      [         32:0] ds_end_i,
    input logic      [AddrWidth-1:0] ds_lookup_addr_i,

    // Write pointers, raised by a mount
    output logic [       1:0][LbaWidth:0] part_wptr_o,
    input  logic                          wptr_raise_i,
    input  logic                          wptr_raise_part_i,
    input  logic [LbaWidth:0]             wptr_raise_value_i,

    // Decoded command
    output logic                         dec_valid_o,
    output logic    [      TagWidth-1:0] dec_tag_o,
    output status_e                      dec_status_o,
    output logic                         dec_read_o,
    output logic                         dec_write_o,
    output logic                         dec_trim_o,
    output logic                         dec_flush_o,
    output logic    [              15:0] dec_cid_o,
    output logic                         dec_part_o,
    output logic    [        LbaWidth:0] dec_start_o,
    output logic    [        LbaWidth:0] dec_end_o,
    output logic    [UnitCountWidth-1:0] dec_units_o,
    output logic    [UnitCountWidth-1:0] dec_lookups_o,
    output logic    [     AddrWidth-1:0] dec_lookup_addr_o,
    output logic    [    AddrWidth-13:0] dec_buf_unit_o
);

  `include "mw_assert.svh"

  localparam logic [31:0] MaxUnits = 32'd65536;

  logic [1:0][LbaWidth:0] wptr_q;

  sq_entry_t desc;
  part_cfg_t part_cfg;
  logic [LbaWidth:0] wptr;
  logic is_read;
  logic is_write;
  logic is_trim;
  logic is_flush;
  logic has_range;
  logic has_buffer;
  logic seq_part;

  assign desc       = ds_desc_i;
  assign part_cfg   = cfg_i.part[desc.part];
  assign wptr       = wptr_q[desc.part];
  assign seq_part   = (part_cfg.mode == ModeSeqAppend);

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

  assign bad_part = has_range && !part_cfg.enable;
  assign bad_range = has_range && (ds_end_i > 33'(part_cfg.capacity));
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

  // Units below the write pointer take a lookup, the rest read as zeros
  logic [32:0] below_wptr;
  logic [UnitCountWidth-1:0] lookups;

  assign below_wptr = 33'(wptr) - {1'b0, desc.lba};

  always_comb begin
    lookups = desc.units[UnitCountWidth-1:0];
    if (seq_part) begin
      if (below_wptr[32] || (below_wptr == '0)) begin
        lookups = '0;
      end else if (below_wptr < {1'b0, desc.units}) begin
        lookups = below_wptr[UnitCountWidth-1:0];
      end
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

  logic unused_inputs;
  assign unused_inputs     = ^{cfg_i, part_cfg};

  assign part_wptr_o       = wptr_q;

  assign dec_valid_o       = ds_valid_i;
  assign dec_tag_o         = ds_tag_i;
  assign dec_status_o      = status;
  assign dec_read_o        = ok && is_read;
  assign dec_write_o       = ok && is_write;
  assign dec_trim_o        = ok && is_trim;
  assign dec_flush_o       = ok && is_flush;
  assign dec_cid_o         = desc.cid;
  assign dec_part_o        = desc.part;
  assign dec_start_o       = desc.lba[LbaWidth:0];
  assign dec_end_o         = ds_end_i[LbaWidth:0];
  assign dec_units_o       = desc.units[UnitCountWidth-1:0];
  assign dec_lookups_o     = lookups;
  assign dec_lookup_addr_o = ds_lookup_addr_i;
  assign dec_buf_unit_o    = desc.buf_addr[AddrWidth-1:12];

  `MW_ASSERT_KNOWN(DecodeValidKnown, ds_valid_i)
  `MW_ASSERT(LookupsWithinUnits, (ok && is_read) |-> (lookups <= desc.units[UnitCountWidth-1:0]))
  `MW_ASSERT(AcceptedRangeFits, (ok && has_range) |-> (ds_end_i <= 33'(part_cfg.capacity)))

endmodule
