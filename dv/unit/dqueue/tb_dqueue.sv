module tb_dqueue;
  import adl_pkg::*;

  localparam adl_cfg_t Cfg = AdlBaseCfg;
  localparam int unsigned Entries = Cfg.StoreBufferEntries;
  localparam int unsigned EntryIdWidth = $clog2(Entries);
  localparam int unsigned RowAddrWidth = DwAddrWidth - 1;
  localparam int unsigned Slots = 4;
  localparam int unsigned RoomWidth = $clog2(Slots + 1);
  localparam int unsigned UrgentAfter = 4;
  localparam int unsigned RandomCycles = 60000;

  // Every checked cycle compares room, busy, the load grant, queued, free, retry, the slot flags
  // and the read, write and report requests of both candidates, which is twelve checks at least.
  localparam int unsigned ChecksPerCycle = 12;

  typedef logic [RowAddrWidth-1:0] row_t;
  typedef logic [RowBits-1:0] row_data_t;
  typedef logic [RowBytes-1:0] mask_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [EntryIdWidth-1:0] entry_t;
  typedef logic [DataMacroAddrWidth-1:0] macro_row_t;
  typedef logic [LineAddrWidth-1:0] line_t;

  typedef struct {
    bit              valid;
    entry_t          entry;
    row_t            row;
    way_t            way;
    bit              tx;
    mask_t           mask;
    row_data_t       data;
    bit              read_done;
    bit              read_last;
    int unsigned     read_port;
    row_data_t       merged;
    int unsigned     lost;
    longint unsigned age;
  } slot_t;

  typedef struct {
    bit                 enq;
    entry_t             entry;
    row_t               row;
    way_t               way;
    bit                 tx;
    mask_t              mask;
    row_data_t          data;
    logic [NumWays-1:0] snp_resv;
    logic [NumWays-1:0] fill_resv;
    bit                 ld_req;
    way_t               ld_way;
    bit                 ld_urgent;
    bit                 pressure;
    row_data_t          rdata0;
    row_data_t          rdata1;
    bit                 s2;
    set_t               s2_set;
    way_t               s2_way;
    bit                 victim;
    set_t               victim_set;
    way_t               victim_way;
    bit                 fill;
    set_t               fill_set;
    way_t               fill_way;
    bit                 abort;
  } stim_t;

  typedef struct {
    int unsigned enq;
    int unsigned full;
    int unsigned same_row;
    int unsigned resv;
    int unsigned ld;
    int unsigned ld_urgent;
    int unsigned pressure;
    int unsigned s2;
    int unsigned victim;
    int unsigned fill;
    int unsigned abort;
  } knobs_t;

  logic clk;
  logic rst_n;

  // dut
  logic                                   enq_valid;
  entry_t                                 enq_entry;
  row_t                                   enq_row;
  way_t                                   enq_way;
  logic                                   enq_tx;
  mask_t                                  enq_mask;
  row_data_t                              enq_data;
  logic [RoomWidth-1:0]                   room;
  logic [NumWays-1:0]                     snp_resv_ways;
  logic [NumWays-1:0]                     fill_resv_ways;
  logic                                   ld_req;
  way_t                                   ld_way;
  logic                                   ld_urgent;
  logic                                   pressure;
  logic                                   ld_gnt;
  logic [1:0]                             rd_req;
  logic [1:0][WayWidth-1:0]               rd_way;
  logic [1:0][DataMacroAddrWidth-1:0]     rd_row;
  logic [1:0]                             rd_urgent;
  logic [1:0][RowBits-1:0]                rd_rdata;
  logic [1:0]                             wr_req;
  logic [1:0][WayWidth-1:0]               wr_way;
  logic [1:0][DataMacroAddrWidth-1:0]     wr_row;
  logic [1:0][RowBits-1:0]                wr_data;
  logic [1:0]                             wr_urgent;
  logic [1:0]                             write_valid;
  logic [1:0][SetWidth-1:0]               write_set;
  logic [1:0][WayWidth-1:0]               write_way;
  logic [1:0]                             write_tx;
  logic [Entries-1:0]                     free;
  logic [Entries-1:0]                     retry;
  logic [Entries-1:0]                     queued;
  logic                                   snp_s2_valid;
  set_t                                   snp_s2_set;
  way_t                                   snp_s2_way;
  logic                                   victim_inval_valid;
  set_t                                   victim_inval_set;
  way_t                                   victim_inval_way;
  logic                                   fill_inst_valid;
  set_t                                   fill_inst_set;
  way_t                                   fill_inst_way;
  logic                                   tx_abort;
  logic [Slots-1:0]                       slot_valid;
  logic [Slots-1:0][LineAddrWidth-1:0]    slot_line;
  logic [Slots-1:0]                       slot_tx;
  logic                                   busy;

  adl_pipe_dqueue #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .enq_valid_i         (enq_valid),
      .enq_entry_i         (enq_entry),
      .enq_row_i           (enq_row),
      .enq_way_i           (enq_way),
      .enq_tx_i            (enq_tx),
      .enq_mask_i          (enq_mask),
      .enq_data_i          (enq_data),
      .room_o              (room),
      .snp_resv_ways_i     (snp_resv_ways),
      .fill_resv_ways_i    (fill_resv_ways),
      .ld_req_i            (ld_req),
      .ld_way_i            (ld_way),
      .ld_urgent_i         (ld_urgent),
      .pressure_i          (pressure),
      .ld_gnt_o            (ld_gnt),
      .rd_req_o            (rd_req),
      .rd_way_o            (rd_way),
      .rd_row_o            (rd_row),
      .rd_urgent_o         (rd_urgent),
      .rd_rdata_i          (rd_rdata),
      .wr_req_o            (wr_req),
      .wr_way_o            (wr_way),
      .wr_row_o            (wr_row),
      .wr_data_o           (wr_data),
      .wr_urgent_o         (wr_urgent),
      .write_valid_o       (write_valid),
      .write_set_o         (write_set),
      .write_way_o         (write_way),
      .write_tx_o          (write_tx),
      .free_o              (free),
      .retry_o             (retry),
      .queued_o            (queued),
      .snp_s2_valid_i      (snp_s2_valid),
      .snp_s2_set_i        (snp_s2_set),
      .snp_s2_way_i        (snp_s2_way),
      .victim_inval_valid_i(victim_inval_valid),
      .victim_inval_set_i  (victim_inval_set),
      .victim_inval_way_i  (victim_inval_way),
      .fill_inst_valid_i   (fill_inst_valid),
      .fill_inst_set_i     (fill_inst_set),
      .fill_inst_way_i     (fill_inst_way),
      .tx_abort_i          (tx_abort),
      .slot_valid_o        (slot_valid),
      .slot_line_o         (slot_line),
      .slot_tx_o           (slot_tx),
      .busy_o              (busy)
  );

  initial clk = 1'b0;
  always #5ns clk = ~clk;

  // reference model of the slots
  slot_t           model          [Slots];
  longint unsigned next_age;

  // prediction of the current cycle
  int              exp_room;
  bit              exp_ld_gnt;
  int              exp_rd_slot    [2];
  int              exp_wr_slot    [2];
  bit              exp_rd_gnt     [2];
  bit              exp_wr_gnt     [2];
  row_data_t       exp_wr_data    [2];
  bit              ready_rd       [Slots];
  bit              ready_wr       [Slots];
  bit              cancel         [Slots];
  logic [NumWays-1:0] exp_resv;

  // row pool: three sets, three lines each on distinct ways
  row_t            pool_line_row  [9];
  way_t            pool_way       [9];

  // statistics and reached cases
  int unsigned     cycles;
  int unsigned     checked_cycles;
  int unsigned     checks;
  int unsigned     enqueued;
  int unsigned     writes;
  int unsigned     reads;
  int unsigned     two_writes;
  int unsigned     two_reads;
  int unsigned     four_ways;
  int unsigned     merged_writes;
  int unsigned     stored_merge_writes;
  int unsigned     row_order_holds;
  int unsigned     urgent_candidates;
  int unsigned     urgent_beat_load;
  int unsigned     load_urgent_wins;
  int unsigned     pressure_beat_load;
  int unsigned     load_beat_drain;
  int unsigned     event_blocked_writes;
  int unsigned     cancels_s2;
  int unsigned     cancels_victim;
  int unsigned     cancels_fill;
  int unsigned     dropped_reads;
  int unsigned     abort_cancels;
  int unsigned     full_queue;
  int unsigned     way_conflicts;

  function automatic void fail(input string message);
    $display("[%0t] ERROR: %s", $time, message);
    $fatal(1, "tb_dqueue failed");
  endfunction

  function automatic set_t set_of(row_t row);
    return row[RowSelWidth+:SetWidth];
  endfunction

  function automatic macro_row_t macro_row_of(row_t row);
    return row[DataMacroAddrWidth-1:0];
  endfunction

  function automatic line_t line_of(row_t row);
    return row[RowAddrWidth-1:RowSelWidth];
  endfunction

  function automatic row_data_t merge(row_data_t under, row_data_t bytes, mask_t mask);
    row_data_t result;
    result = under;
    for (int b = 0; b < RowBytes; b++) if (mask[b]) result[8*b+:8] = bytes[8*b+:8];
    return result;
  endfunction

  function automatic row_data_t random_row_data();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic bit chance(int unsigned permille);
    return ($urandom() % 1000) < permille;
  endfunction

  function automatic stim_t idle_stim();
    stim_t s;
    s = '{default: '0};
    s.rdata0 = random_row_data();
    s.rdata1 = random_row_data();
    return s;
  endfunction

  function automatic void clear_model();
    for (int slot = 0; slot < Slots; slot++) model[slot] = '{default: '0};
    next_age = 0;
  endfunction

  function automatic int occupied();
    int count;
    count = 0;
    for (int slot = 0; slot < Slots; slot++) if (model[slot].valid) count++;
    return count;
  endfunction

  function automatic bit entry_queued(entry_t entry);
    for (int slot = 0; slot < Slots; slot++) if (model[slot].valid && model[slot].entry == entry) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit names(bit valid, set_t set, way_t way, int slot);
    return valid && set == set_of(model[slot].row) && way == model[slot].way;
  endfunction

  function automatic bit event_hits(stim_t s, int slot);
    return names(s.s2, s.s2_set, s.s2_way, slot) || names(s.victim, s.victim_set, s.victim_way, slot) ||
           names(s.fill, s.fill_set, s.fill_way, slot);
  endfunction

  function automatic bit older_same_row(int slot);
    for (int other = 0; other < Slots; other++) begin
      if (other != slot && model[other].valid && model[other].age < model[slot].age &&
          model[other].row == model[slot].row) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit urgent(int slot);
    return model[slot].lost >= UrgentAfter;
  endfunction

  function automatic bit ahead(stim_t s, int slot);
    return urgent(slot) || s.pressure;
  endfunction

  function automatic bit loses_to_load(stim_t s, int slot);
    return s.ld_req && s.ld_way == model[slot].way && (s.ld_urgent || !ahead(s, slot));
  endfunction

  // the issue rule of one cycle, from the slots and the inputs
  function automatic void predict(stim_t s);
    int order[$];
    int slot;
    int count;
    logic [NumWays-1:0] used;
    bit ahead_on_load_way;
    row_data_t base;

    for (int candidate = 0; candidate < Slots; candidate++) begin
      if (!model[candidate].valid) continue;
      begin
        int at;
        at = order.size();
        for (int i = 0; i < order.size(); i++) begin
          if (model[order[i]].age > model[candidate].age) begin
            at = i;
            break;
          end
        end
        order.insert(at, candidate);
      end
    end

    exp_room = Slots - occupied();
    exp_resv = s.snp_resv | s.fill_resv;
    for (int i = 0; i < Slots; i++) begin
      ready_wr[i] = 1'b0;
      ready_rd[i] = 1'b0;
      cancel[i] = 1'b0;
      if (!model[i].valid) continue;
      ready_wr[i] = (&model[i].mask || model[i].read_done || model[i].read_last) && !older_same_row(i) && !s.abort &&
                    !event_hits(s, i);
      ready_rd[i] = !(&model[i].mask) && !model[i].read_done && !model[i].read_last && !older_same_row(i) && !s.abort;
      cancel[i] = s.abort || event_hits(s, i);
    end

    // writes first, then reads, oldest first, each on a way of its own
    used = '0;
    exp_wr_slot = '{-1, -1};
    exp_rd_slot = '{-1, -1};
    count = 0;
    foreach (order[i]) begin
      slot = order[i];
      if (count < 2 && ready_wr[slot] && !exp_resv[model[slot].way] && !used[model[slot].way]) begin
        exp_wr_slot[count] = slot;
        used[model[slot].way] = 1'b1;
        count++;
      end
    end
    count = 0;
    foreach (order[i]) begin
      slot = order[i];
      if (count < 2 && ready_rd[slot] && !exp_resv[model[slot].way] && !used[model[slot].way]) begin
        exp_rd_slot[count] = slot;
        used[model[slot].way] = 1'b1;
        count++;
      end
    end

    // the load against the candidates on its way
    ahead_on_load_way = 1'b0;
    for (int p = 0; p < 2; p++) begin
      exp_wr_gnt[p] = 1'b0;
      exp_rd_gnt[p] = 1'b0;
      exp_wr_data[p] = '0;
      if (exp_wr_slot[p] >= 0) begin
        slot = exp_wr_slot[p];
        if (model[slot].way == s.ld_way && ahead(s, slot)) ahead_on_load_way = 1'b1;
        exp_wr_gnt[p] = !loses_to_load(s, slot);
        base = model[slot].merged;
        if (model[slot].read_last) base = (model[slot].read_port == 0) ? s.rdata0 : s.rdata1;
        exp_wr_data[p] = merge(base, model[slot].data, model[slot].mask);
      end
      if (exp_rd_slot[p] >= 0) begin
        slot = exp_rd_slot[p];
        if (model[slot].way == s.ld_way && ahead(s, slot)) ahead_on_load_way = 1'b1;
        exp_rd_gnt[p] = !loses_to_load(s, slot);
      end
    end
    exp_ld_gnt = s.ld_req && !exp_resv[s.ld_way] && (s.ld_urgent || !ahead_on_load_way);
  endfunction

  task automatic expect_bits(string name, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s is %h, expected %h", name, actual, expected));
  endtask

  task automatic compare();
    logic [Entries-1:0] exp_free;
    logic [Entries-1:0] exp_retry;
    logic [Entries-1:0] exp_queued;
    logic [Slots-1:0] exp_valid;
    int slot;
    exp_free = '0;
    exp_retry = '0;
    exp_queued = '0;
    exp_valid = '0;
    for (int i = 0; i < Slots; i++) begin
      if (!model[i].valid) continue;
      exp_valid[i] = 1'b1;
      exp_queued[model[i].entry] = 1'b1;
      if (cancel[i]) exp_retry[model[i].entry] = 1'b1;
    end
    for (int p = 0; p < 2; p++) if (exp_wr_gnt[p]) exp_free[model[exp_wr_slot[p]].entry] = 1'b1;

    expect_bits("room", 64'(room), 64'(exp_room));
    expect_bits("busy", 64'(busy), 64'(exp_valid != '0));
    expect_bits("ld_gnt", 64'(ld_gnt), 64'(exp_ld_gnt));
    expect_bits("queued", 64'(queued), 64'(exp_queued));
    expect_bits("free", 64'(free), 64'(exp_free));
    expect_bits("retry", 64'(retry), 64'(exp_retry));
    expect_bits("slot_valid", 64'(slot_valid), 64'(exp_valid));
    for (int i = 0; i < Slots; i++) begin
      if (!model[i].valid) continue;
      expect_bits($sformatf("slot_line[%0d]", i), 64'(slot_line[i]), 64'(line_of(model[i].row)));
      expect_bits($sformatf("slot_tx[%0d]", i), 64'(slot_tx[i]), 64'(model[i].tx));
    end
    for (int p = 0; p < 2; p++) begin
      expect_bits($sformatf("rd_req[%0d]", p), 64'(rd_req[p]), 64'(exp_rd_slot[p] >= 0));
      if (exp_rd_slot[p] >= 0) begin
        slot = exp_rd_slot[p];
        expect_bits($sformatf("rd_way[%0d]", p), 64'(rd_way[p]), 64'(model[slot].way));
        expect_bits($sformatf("rd_row[%0d]", p), 64'(rd_row[p]), 64'(macro_row_of(model[slot].row)));
        expect_bits($sformatf("rd_urgent[%0d]", p), 64'(rd_urgent[p]), 64'(urgent(slot)));
      end
      expect_bits($sformatf("wr_req[%0d]", p), 64'(wr_req[p]), 64'(exp_wr_slot[p] >= 0));
      if (exp_wr_slot[p] >= 0) begin
        slot = exp_wr_slot[p];
        expect_bits($sformatf("wr_way[%0d]", p), 64'(wr_way[p]), 64'(model[slot].way));
        expect_bits($sformatf("wr_row[%0d]", p), 64'(wr_row[p]), 64'(macro_row_of(model[slot].row)));
        expect_bits($sformatf("wr_urgent[%0d]", p), 64'(wr_urgent[p]), 64'(urgent(slot)));
        checks++;
        if (wr_data[p] !== exp_wr_data[p]) begin
          fail($sformatf("wr_data[%0d] is %h, expected %h", p, wr_data[p], exp_wr_data[p]));
        end
      end
      expect_bits($sformatf("write_valid[%0d]", p), 64'(write_valid[p]), 64'(exp_wr_gnt[p]));
      if (exp_wr_gnt[p]) begin
        slot = exp_wr_slot[p];
        expect_bits($sformatf("write_set[%0d]", p), 64'(write_set[p]), 64'(set_of(model[slot].row)));
        expect_bits($sformatf("write_way[%0d]", p), 64'(write_way[p]), 64'(model[slot].way));
        expect_bits($sformatf("write_tx[%0d]", p), 64'(write_tx[p]), 64'(model[slot].tx));
      end
    end
  endtask

  // reached cases, counted from the prediction before the model moves on
  function automatic void tally(stim_t s);
    int slot;
    int ways;
    if (exp_room == 0) full_queue++;
    if (exp_wr_gnt[0] && exp_wr_gnt[1]) two_writes++;
    if (exp_rd_gnt[0] && exp_rd_gnt[1]) two_reads++;
    ways = 0;
    for (int p = 0; p < 2; p++) begin
      if (exp_wr_slot[p] >= 0) ways++;
      if (exp_rd_slot[p] >= 0) ways++;
    end
    if (ways == 4) four_ways++;
    for (int p = 0; p < 2; p++) begin
      if (exp_wr_gnt[p]) begin
        slot = exp_wr_slot[p];
        writes++;
        if (model[slot].read_last) merged_writes++;
        if (model[slot].read_done) stored_merge_writes++;
      end
      if (exp_rd_gnt[p]) reads++;
      slot = exp_wr_slot[p];
      if (slot >= 0 && urgent(slot)) urgent_candidates++;
      if (slot >= 0 && s.ld_req && s.ld_way == model[slot].way) begin
        if (exp_wr_gnt[p] && urgent(slot) && !s.ld_urgent) urgent_beat_load++;
        if (exp_wr_gnt[p] && !urgent(slot) && s.pressure && !s.ld_urgent) pressure_beat_load++;
        if (!exp_wr_gnt[p] && s.ld_urgent && (urgent(slot) || s.pressure)) load_urgent_wins++;
        if (!exp_wr_gnt[p] && !s.ld_urgent) load_beat_drain++;
      end
      slot = exp_rd_slot[p];
      if (slot >= 0 && urgent(slot)) urgent_candidates++;
      if (slot >= 0 && s.ld_req && s.ld_way == model[slot].way) begin
        if (exp_rd_gnt[p] && urgent(slot) && !s.ld_urgent) urgent_beat_load++;
        if (!exp_rd_gnt[p] && s.ld_urgent && (urgent(slot) || s.pressure)) load_urgent_wins++;
      end
      if (slot >= 0 && exp_rd_gnt[p] && cancel[slot]) dropped_reads++;
    end
    for (int i = 0; i < Slots; i++) begin
      if (!model[i].valid) continue;
      if (older_same_row(i) && !(&model[i].mask) && !model[i].read_done && !model[i].read_last) row_order_holds++;
      if ((&model[i].mask || model[i].read_done || model[i].read_last) && !older_same_row(i) && !s.abort &&
          event_hits(s, i)) begin
        event_blocked_writes++;
      end
      if (!s.abort && names(s.s2, s.s2_set, s.s2_way, i)) cancels_s2++;
      if (!s.abort && names(s.victim, s.victim_set, s.victim_way, i)) cancels_victim++;
      if (!s.abort && names(s.fill, s.fill_set, s.fill_way, i)) cancels_fill++;
    end
    if (s.abort && occupied() >= 2) abort_cancels++;
    for (int a = 0; a < Slots; a++) begin
      for (int b = a + 1; b < Slots; b++) begin
        if (model[a].valid && model[b].valid && model[a].way == model[b].way && model[a].row != model[b].row &&
            ready_wr[a] && ready_wr[b]) begin
          way_conflicts++;
        end
      end
    end
  endfunction

  // the end of the cycle: writes, cancels, read data, lost cycles, then the new entry
  function automatic void advance(stim_t s);
    bit was_free[Slots];
    bit granted[Slots];
    bit read_now[Slots];
    int unsigned port_now[Slots];
    int slot;
    for (int i = 0; i < Slots; i++) begin
      was_free[i] = !model[i].valid;
      granted[i] = 1'b0;
      read_now[i] = 1'b0;
      port_now[i] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      if (exp_wr_gnt[p]) granted[exp_wr_slot[p]] = 1'b1;
      if (exp_rd_gnt[p]) begin
        granted[exp_rd_slot[p]] = 1'b1;
        read_now[exp_rd_slot[p]] = 1'b1;
        port_now[exp_rd_slot[p]] = p;
      end
    end
    for (int i = 0; i < Slots; i++) begin
      if (!model[i].valid) continue;
      if (cancel[i] || (granted[i] && !read_now[i])) begin
        model[i].valid = 1'b0;
        continue;
      end
      if ((ready_rd[i] || ready_wr[i]) && !granted[i] &&
          (exp_resv[model[i].way] || (exp_ld_gnt && s.ld_way == model[i].way))) begin
        if (model[i].lost < UrgentAfter) model[i].lost++;
      end
      if (model[i].read_last) begin
        model[i].merged = merge((model[i].read_port == 0) ? s.rdata0 : s.rdata1, model[i].data, model[i].mask);
        model[i].read_done = 1'b1;
        model[i].read_last = 1'b0;
      end
      if (read_now[i]) begin
        model[i].read_last = 1'b1;
        model[i].read_port = port_now[i];
      end
    end
    if (s.enq) begin
      slot = -1;
      for (int i = Slots - 1; i >= 0; i--) if (was_free[i]) slot = i;
      if (slot < 0) fail("stimulus enqueued with no room");
      model[slot] = '{valid: 1'b1, entry: s.entry, row: s.row, way: s.way, tx: s.tx, mask: s.mask, data: s.data,
                      read_done: 1'b0, read_last: 1'b0, read_port: 0, merged: '0, lost: 0, age: next_age};
      next_age++;
      enqueued++;
    end
  endfunction

  task automatic drive(stim_t s);
    enq_valid = s.enq;
    enq_entry = s.entry;
    enq_row = s.row;
    enq_way = s.way;
    enq_tx = s.tx;
    enq_mask = s.mask;
    enq_data = s.data;
    snp_resv_ways = s.snp_resv;
    fill_resv_ways = s.fill_resv;
    ld_req = s.ld_req;
    ld_way = s.ld_way;
    ld_urgent = s.ld_urgent;
    pressure = s.pressure;
    rd_rdata[0] = s.rdata0;
    rd_rdata[1] = s.rdata1;
    snp_s2_valid = s.s2;
    snp_s2_set = s.s2_set;
    snp_s2_way = s.s2_way;
    victim_inval_valid = s.victim;
    victim_inval_set = s.victim_set;
    victim_inval_way = s.victim_way;
    fill_inst_valid = s.fill;
    fill_inst_set = s.fill_set;
    fill_inst_way = s.fill_way;
    tx_abort = s.abort;
  endtask

  // one cycle: inputs after the edge, outputs compared before the next one
  task automatic step(stim_t s);
    if (s.enq && occupied() == Slots) fail("stimulus enqueued into a full queue");
    drive(s);
    #1ns;
    predict(s);
    compare();
    tally(s);
    advance(s);
    cycles++;
    checked_cycles++;
    @(posedge clk);
    #1ns;
  endtask

  task automatic apply_reset();
    drive(idle_stim());
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    clear_model();
  endtask

  // stimulus

  function automatic entry_t free_entry(output bit found);
    entry_t choices[$];
    for (int e = 0; e < Entries; e++) if (!entry_queued(entry_t'(e))) choices.push_back(entry_t'(e));
    found = choices.size() != 0;
    if (!found) return '0;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  function automatic void new_pool();
    set_t sets[3];
    way_t ways[$];
    for (int k = 0; k < 3; k++) sets[k] = set_t'($urandom());
    sets[1] = sets[0] + set_t'(1 + $urandom_range(3));
    sets[2] = sets[1] + set_t'(1 + $urandom_range(3));
    for (int k = 0; k < 3; k++) begin
      ways.delete();
      for (int w = 0; w < NumWays; w++) ways.push_back(way_t'(w));
      ways.shuffle();
      for (int t = 0; t < 3; t++) begin
        pool_line_row[3*k+t] = {26'($urandom()), 6'($urandom()), sets[k], 2'b00};
        pool_way[3*k+t] = ways[t];
      end
    end
  endfunction

  function automatic mask_t random_mask(int unsigned full_permille);
    mask_t mask;
    if (chance(full_permille)) return '1;
    case ($urandom_range(2))
      0: mask = mask_t'(16'h00ff << (8 * $urandom_range(1)));
      1: mask = mask_t'(1) << $urandom_range(RowBytes - 1);
      default: mask = mask_t'($urandom());
    endcase
    if (mask == '0) mask = mask_t'(1);
    if (&mask) mask[$urandom_range(RowBytes - 1)] = 1'b0;
    return mask;
  endfunction

  // a set and way of a queued entry, or of the pool
  function automatic void pick_target(output set_t set, output way_t way);
    int slots_in[$];
    int index;
    for (int i = 0; i < Slots; i++) if (model[i].valid) slots_in.push_back(i);
    if (slots_in.size() != 0 && chance(700)) begin
      index = slots_in[$urandom_range(slots_in.size() - 1)];
      set = set_of(model[index].row);
      way = model[index].way;
    end else begin
      index = $urandom_range(8);
      set = set_of(pool_line_row[index]);
      way = pool_way[index];
    end
  endfunction

  function automatic way_t busy_way();
    set_t set;
    way_t way;
    pick_target(set, way);
    return way;
  endfunction

  function automatic bit event_names(stim_t s, row_t row, way_t way);
    set_t set;
    set = set_of(row);
    return (s.s2 && s.s2_set == set && s.s2_way == way) || (s.victim && s.victim_set == set && s.victim_way == way) ||
           (s.fill && s.fill_set == set && s.fill_way == way);
  endfunction

  function automatic stim_t random_stim(knobs_t k);
    stim_t s;
    int index;
    int slots_in[$];
    bit found;
    s = idle_stim();
    if (chance(k.resv)) s.snp_resv[busy_way()] = 1'b1;
    if (chance(k.resv)) s.fill_resv[busy_way()] = 1'b1;
    s.ld_req = chance(k.ld);
    s.ld_way = chance(600) ? busy_way() : way_t'($urandom());
    s.ld_urgent = chance(k.ld_urgent);
    s.pressure = chance(k.pressure);
    if (chance(k.s2)) begin
      s.s2 = 1'b1;
      pick_target(s.s2_set, s.s2_way);
    end
    if (chance(k.victim)) begin
      s.victim = 1'b1;
      pick_target(s.victim_set, s.victim_way);
    end
    if (chance(k.fill)) begin
      s.fill = 1'b1;
      pick_target(s.fill_set, s.fill_way);
    end
    s.abort = chance(k.abort);

    // A D1 hit never comes in an abort cycle or in the cycle of an event on its line, because
    // D1 applies those events to its own compare.
    if (occupied() < Slots && !s.abort && chance(k.enq)) begin
      s.entry = free_entry(found);
      for (int i = 0; i < Slots; i++) if (model[i].valid) slots_in.push_back(i);
      if (slots_in.size() != 0 && chance(k.same_row)) begin
        index = slots_in[$urandom_range(slots_in.size() - 1)];
        s.row = model[index].row;
        s.way = model[index].way;
      end else begin
        index = $urandom_range(8);
        s.row = pool_line_row[index] | row_t'($urandom_range(RowsPerLine - 1));
        s.way = pool_way[index];
      end
      s.tx = chance(300);
      s.mask = random_mask(k.full);
      s.data = random_row_data();
      s.enq = found && !event_names(s, s.row, s.way);
    end
    return s;
  endfunction

  // directed cases with values worked out by hand, the model checking every output as well

  function automatic stim_t enq_stim(entry_t entry, row_t row, way_t way, mask_t mask, row_data_t data, bit tx = 1'b0);
    stim_t s;
    s = idle_stim();
    s.enq = 1'b1;
    s.entry = entry;
    s.row = row;
    s.way = way;
    s.tx = tx;
    s.mask = mask;
    s.data = data;
    return s;
  endfunction

  task automatic directed_basic();
    stim_t s;
    row_t row;
    row_data_t data;
    row_data_t under;
    row = {26'h123_4567, 6'h05, 6'd9, 2'd2};
    data = random_row_data();

    // a full row writes in the cycle after it enters
    step(enq_stim(3'd2, row, 3'd4, '1, data, 1'b1));
    s = idle_stim();
    drive(s);
    #1ns;
    if (wr_req !== 2'b01 || rd_req !== 2'b00) fail("full row: one write candidate in element 0 expected");
    if (wr_data[0] !== data || wr_way[0] !== 3'd4 || wr_row[0] !== {6'd9, 2'd2}) fail("full row: write port");
    if (write_valid !== 2'b01 || write_set[0] !== 6'd9 || write_tx[0] !== 1'b1) fail("full row: write report");
    if (free !== 8'b0000_0100 || slot_valid !== 4'b0001 || slot_line[0] !== row[RowAddrWidth-1:2]) fail("full row: slot");
    step(s);
    if (busy !== 1'b0 || room !== 3'd4) fail("full row: the queue is not empty after the write");

    // a partial row reads, then writes the read row merged under its bytes
    step(enq_stim(3'd5, row, 3'd4, 16'h00f0, data));
    s = idle_stim();
    drive(s);
    #1ns;
    if (rd_req !== 2'b01 || wr_req !== 2'b00 || rd_way[0] !== 3'd4) fail("partial row: read candidate expected");
    step(s);
    under = random_row_data();
    s = idle_stim();
    s.rdata0 = under;
    drive(s);
    #1ns;
    if (wr_req !== 2'b01 || wr_data[0] !== {under[127:64], data[63:32], under[31:0]}) begin
      fail("partial row: the write does not carry bytes 4 to 7 over the row read");
    end
    step(s);
    if (busy !== 1'b0) fail("partial row: the queue is not empty after the write");
  endtask

  task automatic directed_same_row();
    stim_t s;
    row_t row;
    row = {26'h0ab_cdef, 6'h11, 6'd20, 2'd1};

    // the younger entry of a row reads only after the older has written
    step(enq_stim(3'd0, row, 3'd1, 16'h000f, random_row_data()));
    step(enq_stim(3'd1, row, 3'd1, 16'hf000, random_row_data()));
    s = idle_stim();
    drive(s);
    #1ns;
    if (rd_req !== 2'b00 || wr_req !== 2'b01) fail("same row: the older entry writes and the younger does not read");
    step(s);
    s = idle_stim();
    drive(s);
    #1ns;
    if (rd_req !== 2'b01 || wr_req !== 2'b00) fail("same row: the younger entry reads after the older has written");
    step(s);
    step(idle_stim());
    if (busy !== 1'b0) fail("same row: entries left");
  endtask

  task automatic directed_urgency();
    stim_t s;
    row_t row;
    row = {26'h000_0042, 6'h02, 6'd33, 2'd0};

    // four cycles lost to the snoop reservation make the entry urgent, and it then beats a load
    step(enq_stim(3'd6, row, 3'd5, '1, random_row_data()));
    for (int i = 0; i < UrgentAfter; i++) begin
      s = idle_stim();
      s.snp_resv = 8'b0010_0000;
      step(s);
    end
    s = idle_stim();
    s.ld_req = 1'b1;
    s.ld_way = 3'd5;
    drive(s);
    #1ns;
    if (wr_req !== 2'b01 || wr_urgent[0] !== 1'b1 || ld_gnt !== 1'b0 || write_valid !== 2'b01) begin
      fail("urgency: the urgent write does not go ahead of the load");
    end
    step(s);

    // an urgent load goes ahead of an urgent drain
    step(enq_stim(3'd6, row, 3'd5, '1, random_row_data()));
    for (int i = 0; i < UrgentAfter; i++) begin
      s = idle_stim();
      s.fill_resv = 8'b0010_0000;
      step(s);
    end
    s = idle_stim();
    s.ld_req = 1'b1;
    s.ld_way = 3'd5;
    s.ld_urgent = 1'b1;
    drive(s);
    #1ns;
    if (ld_gnt !== 1'b1 || write_valid !== 2'b00) fail("urgency: the urgent load does not go ahead");
    step(s);
    step(idle_stim());

    // pressure puts a fresh drain ahead of a plain load
    step(enq_stim(3'd6, row, 3'd5, '1, random_row_data()));
    s = idle_stim();
    s.pressure = 1'b1;
    s.ld_req = 1'b1;
    s.ld_way = 3'd5;
    drive(s);
    #1ns;
    if (ld_gnt !== 1'b0 || write_valid !== 2'b01) fail("pressure: the drain does not go ahead of the load");
    step(s);
    if (busy !== 1'b0) fail("urgency: entries left");
  endtask

  task automatic directed_cancel();
    stim_t s;
    row_t row;
    row = {26'h1f0_0001, 6'h3a, 6'd47, 2'd3};

    // an S2 event on the set and way cancels an entry whose read is granted in that cycle
    step(enq_stim(3'd3, row, 3'd7, 16'h0ff0, random_row_data()));
    s = idle_stim();
    s.s2 = 1'b1;
    s.s2_set = 6'd47;
    s.s2_way = 3'd7;
    drive(s);
    #1ns;
    if (rd_req !== 2'b01 || retry !== 8'b0000_1000 || free !== '0) fail("cancel: retry of the entry expected");
    step(s);
    if (busy !== 1'b0) fail("cancel: the cancelled entry is still queued");

    // a full row is not written in the cycle of a victim invalidation of its line
    step(enq_stim(3'd3, row, 3'd7, '1, random_row_data()));
    s = idle_stim();
    s.victim = 1'b1;
    s.victim_set = 6'd47;
    s.victim_way = 3'd7;
    drive(s);
    #1ns;
    if (wr_req !== 2'b00 || write_valid !== 2'b00 || retry !== 8'b0000_1000) fail("cancel: write in a victim cycle");
    step(s);

    // an abort cancels every entry and no write issues
    step(enq_stim(3'd0, row, 3'd7, '1, random_row_data()));
    step(enq_stim(3'd1, row ^ row_t'(4), 3'd2, '1, random_row_data()));
    s = idle_stim();
    s.abort = 1'b1;
    s.ld_req = 1'b1;
    s.ld_way = 3'd7;
    step(s);
    if (busy !== 1'b0) fail("abort: entries left");
  endtask

  task automatic directed_four_ways();
    stim_t s;
    row_t base;
    base = {26'h2aa_5555, 6'h15, 6'd12, 2'd0};

    // two full rows and two partial rows on four ways issue two writes and two reads together
    step(enq_stim(3'd0, base, 3'd0, '1, random_row_data()));
    s = enq_stim(3'd1, base | row_t'(1), 3'd1, 16'h0001, random_row_data());
    s.snp_resv = 8'b0000_0001;
    step(s);
    s = enq_stim(3'd2, base | row_t'(2), 3'd2, 16'h0100, random_row_data());
    s.snp_resv = 8'b0000_0011;
    step(s);
    s = enq_stim(3'd3, base + row_t'(4), 3'd3, '1, random_row_data());
    s.fill_resv = 8'b0000_0111;
    step(s);
    s = idle_stim();
    drive(s);
    #1ns;
    if (room !== 3'd0 || wr_req !== 2'b11 || rd_req !== 2'b11) fail("four ways: two writes and two reads expected");
    if (wr_way[0] !== 3'd0 || wr_way[1] !== 3'd3 || rd_way[0] !== 3'd1 || rd_way[1] !== 3'd2) begin
      fail("four ways: candidates out of age order");
    end
    step(s);
    repeat (3) step(idle_stim());
    if (busy !== 1'b0) fail("four ways: entries left");
  endtask

  task automatic random_phase(string name, knobs_t k, int unsigned count);
    new_pool();
    for (int i = 0; i < count; i++) begin
      if (i % 2000 == 1999) new_pool();
      step(random_stim(k));
    end
    $display("tb_dqueue: %s, %0d cycles", name, count);
  endtask

  initial begin
    knobs_t k;
    int unsigned minimum;
    cycles = 0;
    checked_cycles = 0;
    checks = 0;
    clear_model();
    apply_reset();

    directed_basic();
    directed_same_row();
    directed_urgency();
    directed_cancel();
    directed_four_ways();

    k = '{enq: 450, full: 300, same_row: 250, resv: 150, ld: 500, ld_urgent: 150, pressure: 150, s2: 30,
          victim: 20, fill: 20, abort: 5};
    random_phase("mixed traffic", k, RandomCycles / 3);
    k = '{enq: 600, full: 200, same_row: 400, resv: 400, ld: 700, ld_urgent: 100, pressure: 100, s2: 10,
          victim: 5, fill: 5, abort: 2};
    random_phase("reserved ways and loads", k, RandomCycles / 3);
    apply_reset();
    k = '{enq: 500, full: 400, same_row: 300, resv: 100, ld: 300, ld_urgent: 300, pressure: 300, s2: 120,
          victim: 80, fill: 80, abort: 20};
    random_phase("line events and aborts", k, RandomCycles / 3);

    minimum = ChecksPerCycle * checked_cycles;
    $display("tb_dqueue: %0d cycles, %0d checks (minimum %0d), %0d entries, %0d writes, %0d reads", cycles, checks,
             minimum, enqueued, writes, reads);
    $display("%s", $sformatf({"tb_dqueue: two writes %0d, two reads %0d, four ways %0d, writes of a row read the cycle before %0d,",
              " of a stored merge %0d, younger reads held by an older entry of the row %0d"}, two_writes, two_reads,
             four_ways, merged_writes, stored_merge_writes, row_order_holds));
    $display("%s", $sformatf({"tb_dqueue: urgent candidates %0d, urgent drain over a load %0d, pressure drain over a load %0d,",
              " urgent load over a drain %0d, load over a drain %0d"}, urgent_candidates, urgent_beat_load,
             pressure_beat_load, load_urgent_wins, load_beat_drain));
    $display("%s", $sformatf({"tb_dqueue: writes held by an event %0d, cancels by S2 %0d, victim %0d, fill %0d, reads dropped %0d,",
              " aborts of two or more entries %0d, full queue %0d, ready writes sharing a way %0d"},
             event_blocked_writes, cancels_s2, cancels_victim, cancels_fill, dropped_reads, abort_cancels, full_queue,
             way_conflicts));
    if (checks < minimum) fail($sformatf("%0d checks, fewer than the minimum of %0d", checks, minimum));
    if (two_writes == 0 || two_reads == 0 || four_ways == 0 || merged_writes == 0 || stored_merge_writes == 0 ||
        row_order_holds == 0 || urgent_beat_load == 0 || pressure_beat_load == 0 || load_urgent_wins == 0 ||
        load_beat_drain == 0 || event_blocked_writes == 0 || cancels_s2 == 0 || cancels_victim == 0 ||
        cancels_fill == 0 || dropped_reads == 0 || abort_cancels == 0 || full_queue == 0 || way_conflicts == 0) begin
      fail("a case was never reached");
    end
    $display("TEST PASSED: tb_dqueue");
    $finish;
  end

endmodule
