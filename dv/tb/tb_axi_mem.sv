// DRAM model: AXI4 subordinate over the sparse store

module tb_axi_mem
  import mw_tb_pkg::*;
#(
  parameter int unsigned DataWidth = 128,
  parameter int unsigned IdWidth = 4,
  parameter string Name = "m_axi",
  parameter bit CheckClients = 1'b1
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // write address
  input  logic [IdWidth-1:0]     aw_id_i,
  input  logic [39:0]            aw_addr_i,
  input  logic [7:0]             aw_len_i,
  input  logic [2:0]             aw_size_i,
  input  logic [1:0]             aw_burst_i,
  input  logic                   aw_valid_i,
  output logic                   aw_ready_o,
  // write data
  input  logic [DataWidth-1:0]   w_data_i,
  input  logic [DataWidth/8-1:0] w_strb_i,
  input  logic                   w_last_i,
  input  logic                   w_valid_i,
  output logic                   w_ready_o,
  // write response
  output logic [IdWidth-1:0]     b_id_o,
  output logic [1:0]             b_resp_o,
  output logic                   b_valid_o,
  input  logic                   b_ready_i,
  // read address
  input  logic [IdWidth-1:0]     ar_id_i,
  input  logic [39:0]            ar_addr_i,
  input  logic [7:0]             ar_len_i,
  input  logic [2:0]             ar_size_i,
  input  logic [1:0]             ar_burst_i,
  input  logic                   ar_valid_i,
  output logic                   ar_ready_o,
  // read data
  output logic [IdWidth-1:0]     r_id_o,
  output logic [DataWidth-1:0]   r_data_o,
  output logic [1:0]             r_resp_o,
  output logic                   r_last_o,
  output logic                   r_valid_o,
  input  logic                   r_ready_i
);

  localparam int unsigned Bytes = DataWidth / 8;
  localparam int unsigned Words = DataWidth / 128;

  typedef struct {
    logic [IdWidth-1:0] id;
    logic [39:0]        addr;
    int unsigned        len;
    int unsigned        beat;
    longint unsigned    due;
  } burst_t;

  burst_t aw_pending[$];
  burst_t b_pending[$];
  burst_t r_pending[$];
  logic [DataWidth+Bytes:0] w_fifo[$];
  int     outstanding_rd[4], outstanding_wr[4];
  int     r_current;
  logic [39:0] r_beat_addr;
  longint unsigned writes_done, reads_done;

  // payload of the previous cycle, for the stability rule
  logic [63:0] aw_hold, ar_hold;
  logic [DataWidth+Bytes:0] w_hold;
  logic aw_wait, ar_wait, w_wait;

  function automatic int unsigned latency();
    return dram_lat_min + ($urandom % (dram_lat_max - dram_lat_min + 1));
  endfunction

  function automatic bit burst_ok(logic [39:0] addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                  string kind);
    bit ok = 1;
    if (burst != 2'b01) begin
      tb_error($sformatf("%s %s: burst type %0d is not INCR", Name, kind, burst));
      ok = 0;
    end
    if ((1 << size) != Bytes) begin
      tb_error($sformatf("%s %s: size %0d is not the bus width", Name, kind, size));
      ok = 0;
    end
    if (addr % Bytes != 0) begin
      tb_error($sformatf("%s %s: address %h not aligned", Name, kind, addr));
      ok = 0;
    end
    if ((addr & 40'hfff) + (longint'(len) + 1) * Bytes > 4096) begin
      tb_error($sformatf("%s %s: burst at %h len %0d crosses 4 KiB", Name, kind, addr, len));
      ok = 0;
    end
    return ok;
  endfunction

  // Pick an eligible response: due, and the oldest of its ID
  function automatic int pick(ref burst_t q[$]);
    automatic int choice = -1;
    automatic int seen = 0;
    automatic logic [(1<<IdWidth)-1:0] blocked = '0;
    for (int i = 0; i < q.size(); i++) begin
      if (!blocked[q[i].id] && q[i].due <= cycle) begin
        seen++;
        if (choice < 0 || ($urandom % seen) == 0) choice = i;
      end
      blocked[q[i].id] = 1'b1;
    end
    return choice;
  endfunction

  function automatic logic [DataWidth-1:0] read_beat(logic [39:0] addr);
    logic [DataWidth-1:0] data;
    for (int w = 0; w < Words; w++) begin
      bit [127:0] part;
      tb_dram_rd128(longint'(addr) + 16 * w, part);
      data[128*w+:128] = part;
    end
    return data;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pending.delete();
      w_fifo.delete();
      outstanding_rd = '{default: 0};
      outstanding_wr = '{default: 0};
      b_pending.delete();
      r_pending.delete();
      r_current <= -1;
      aw_ready_o <= 1'b0;
      w_ready_o <= 1'b0;
      ar_ready_o <= 1'b0;
      b_valid_o <= 1'b0;
      r_valid_o <= 1'b0;
      b_id_o <= '0;
      b_resp_o <= '0;
      r_id_o <= '0;
      r_data_o <= '0;
      r_resp_o <= '0;
      r_last_o <= 1'b0;
      aw_wait <= 1'b0;
      ar_wait <= 1'b0;
      w_wait <= 1'b0;
    end else begin
      // check stable payload while waiting
      if (aw_wait && !(aw_valid_i && aw_hold == {aw_id_i, aw_addr_i, aw_len_i, aw_size_i, aw_burst_i}))
        tb_error($sformatf("%s: AW changed or dropped before its handshake", Name));
      if (ar_wait && !(ar_valid_i && ar_hold == {ar_id_i, ar_addr_i, ar_len_i, ar_size_i, ar_burst_i}))
        tb_error($sformatf("%s: AR changed or dropped before its handshake", Name));
      if (w_wait && !(w_valid_i && w_hold == {w_data_i, w_strb_i, w_last_i}))
        tb_error($sformatf("%s: W changed or dropped before its handshake", Name));
      aw_wait <= aw_valid_i && !aw_ready_o;
      ar_wait <= ar_valid_i && !ar_ready_o;
      w_wait <= w_valid_i && !w_ready_o;
      aw_hold <= 64'({aw_id_i, aw_addr_i, aw_len_i, aw_size_i, aw_burst_i});
      ar_hold <= 64'({ar_id_i, ar_addr_i, ar_len_i, ar_size_i, ar_burst_i});
      w_hold <= {w_data_i, w_strb_i, w_last_i};

      // write address
      if (aw_valid_i && aw_ready_o) begin
        burst_t b;
        void'(burst_ok(aw_addr_i, aw_len_i, aw_size_i, aw_burst_i, "AW"));
        b.id = aw_id_i;
        b.addr = aw_addr_i;
        b.len = aw_len_i;
        b.beat = 0;
        b.due = 0;
        aw_pending.push_back(b);
        if (dram_trace) tb_note($sformatf("%s AW id %h addr %h len %0d", Name, aw_id_i, aw_addr_i, aw_len_i));
        if (CheckClients) begin
          outstanding_wr[aw_id_i[IdWidth-1-:2]]++;
          if (outstanding_wr[aw_id_i[IdWidth-1-:2]] > 16)
            tb_rule("axi_outstanding", $sformatf("%s: client %0d has more than 16 writes outstanding", Name,
                                                 aw_id_i[IdWidth-1-:2]));
        end
      end

      // write data, which may arrive ahead of its address
      if (w_valid_i && w_ready_o) begin
        w_fifo.push_back({w_data_i, w_strb_i, w_last_i});
        if (dram_trace) tb_note($sformatf("%s W last %0d strb %h data %h", Name, w_last_i, w_strb_i, w_data_i));
      end
      while (w_fifo.size() > 0 && aw_pending.size() > 0) begin
        automatic burst_t b = aw_pending[0];
        automatic logic [39:0] addr = b.addr + 40'(b.beat * Bytes);
        automatic logic [DataWidth+Bytes:0] beat = w_fifo.pop_front();
        for (int w = 0; w < Words; w++) begin
          tb_dram_wr128(longint'(addr) + 16 * w, beat[Bytes+1+128*w+:128], int'(beat[1+16*w+:16]));
          if (CheckClients) mon_m_axi_write(longint'(addr) + 16 * w, beat[Bytes+1+128*w+:128], beat[1+16*w+:16]);
        end
        if (beat[0] != (b.beat == b.len))
          tb_error($sformatf("%s: W last=%0d on beat %0d of a %0d-beat burst at %h", Name, beat[0], b.beat,
                             b.len + 1, b.addr));
        if (b.beat == b.len) begin
          b.due = cycle + latency();
          b_pending.push_back(b);
          void'(aw_pending.pop_front());
        end else begin
          aw_pending[0].beat = b.beat + 1;
        end
      end

      // write response
      if (b_valid_o && b_ready_i) begin
        b_valid_o <= 1'b0;
        writes_done++;
        if (CheckClients) outstanding_wr[b_id_o[IdWidth-1-:2]]--;
      end
      if (!(b_valid_o && !b_ready_i) && ($urandom % 100) < dram_valid_pct) begin
        automatic int i = pick(b_pending);
        if (i >= 0) begin
          b_id_o <= b_pending[i].id;
          b_resp_o <= 2'b00;
          b_valid_o <= 1'b1;
          b_pending.delete(i);
        end
      end

      // read address
      if (ar_valid_i && ar_ready_o) begin
        burst_t b;
        void'(burst_ok(ar_addr_i, ar_len_i, ar_size_i, ar_burst_i, "AR"));
        b.id = ar_id_i;
        b.addr = ar_addr_i;
        b.len = ar_len_i;
        b.beat = 0;
        b.due = cycle + latency();
        r_pending.push_back(b);
        if (CheckClients) begin
          outstanding_rd[ar_id_i[IdWidth-1-:2]]++;
          if (outstanding_rd[ar_id_i[IdWidth-1-:2]] > 16)
            tb_rule("axi_outstanding", $sformatf("%s: client %0d has more than 16 reads outstanding", Name,
                                                 ar_id_i[IdWidth-1-:2]));
        end
      end

      // read data, one burst at a time unless interleaving is on
      if (r_valid_o && r_ready_i) begin
        r_valid_o <= 1'b0;
        if (CheckClients) mon_m_axi_read(longint'(r_beat_addr));
        if (r_last_o) begin
          reads_done++;
          if (CheckClients) outstanding_rd[r_id_o[IdWidth-1-:2]]--;
        end
      end
      if (!(r_valid_o && !r_ready_i) && ($urandom % 100) < dram_valid_pct) begin
        automatic int i = -1;
        if (r_current >= 0) begin
          for (int k = 0; k < r_pending.size(); k++)
            if (r_pending[k].beat != 0 && r_pending[k].id == r_id_o) begin
              i = k;
              break;
            end
        end
        if (i < 0) i = pick(r_pending);
        if (i >= 0) begin
          automatic burst_t b = r_pending[i];
          r_id_o <= b.id;
          r_beat_addr <= b.addr + 40'(b.beat * Bytes);
          r_data_o <= read_beat(b.addr + 40'(b.beat * Bytes));
          r_resp_o <= 2'b00;
          r_last_o <= b.beat == b.len;
          r_valid_o <= 1'b1;
          if (b.beat == b.len) begin
            r_pending.delete(i);
            r_current <= -1;
          end else begin
            r_pending[i].beat = b.beat + 1;
            r_current <= i;
          end
        end
      end

      // random ready, W only while an address waits for data
      aw_ready_o <= ($urandom % 100) < dram_ready_pct;
      ar_ready_o <= ($urandom % 100) < dram_ready_pct;
      w_ready_o <= w_fifo.size() < 64 && ($urandom % 100) < dram_ready_pct;
    end
  end

endmodule
