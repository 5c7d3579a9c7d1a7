module fv_tag
  import adl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     ld_tag_req_i,
    input logic [     SetWidth-1:0] ld_tag_set_i,
    input logic [LineAddrWidth-1:0] ld_tag_line_i,
    input logic                     ld_hit_valid_i,
    input logic [     SetWidth-1:0] ld_hit_set_i,
    input logic [     WayWidth-1:0] ld_hit_way_i,
    input logic                     ld_hit_tx_i,

    input logic                          dr_tag_req_i,
    input logic      [     SetWidth-1:0] dr_tag_set_i,
    input logic      [LineAddrWidth-1:0] dr_tag_line_i,
    input logic      [              1:0] dr_write_valid_i,
    input logic [1:0][     SetWidth-1:0] dr_write_set_i,
    input logic [1:0][     WayWidth-1:0] dr_write_way_i,
    input logic      [              1:0] dr_write_tx_i,

    input logic                          snp_tag_req_i,
    input logic      [     SetWidth-1:0] snp_tag_set_i,
    input logic      [LineAddrWidth-1:0] snp_tag_line_i,
    input logic                          snp_update_valid_i,
    input logic      [     SetWidth-1:0] snp_update_set_i,
    input logic      [     WayWidth-1:0] snp_update_way_i,
    input adl_mesi_e                     snp_update_state_i,

    input logic                     fill_tag_rd_req_i,
    input logic      [SetWidth-1:0] fill_tag_rd_set_i,
    input logic                     fill_tag_wr_req_i,
    input logic      [SetWidth-1:0] fill_tag_wr_set_i,
    input logic      [WayWidth-1:0] fill_tag_wr_way_i,
    input logic      [TagWidth-1:0] fill_tag_wr_tag_i,
    input adl_mesi_e                fill_tag_wr_state_i,
    input logic                     fill_tag_wr_r_i,
    input logic                     victim_inval_valid_i,
    input logic      [SetWidth-1:0] victim_inval_set_i,
    input logic      [WayWidth-1:0] victim_inval_way_i,
    input logic                     clean_ack_valid_i,
    input logic      [SetWidth-1:0] clean_ack_set_i,
    input logic      [WayWidth-1:0] clean_ack_way_i,

    input logic tx_gang_clear_i,
    input logic tx_gang_inval_i,

    input logic [SetWidth-1:0]                                   ld_state_set_i,
    input logic [SetWidth-1:0]                                   dr_d1_state_set_i,
    input logic [SetWidth-1:0]                                   snp_state_set_i,
    input logic [AdlBaseCfg.FillBufferEntries-1:0][SetWidth-1:0] fill_state_set_i
);

  localparam int unsigned FillNum = AdlBaseCfg.FillBufferEntries;

  typedef logic [NumWays-1:0][TagWidth-1:0] tag_row_t;

  // The free load inputs are a C1 hit in the cycle that reads its row. The
  // load pipe reports it to the tag from flops in the next cycle, and these
  // flops stand for them.
  logic                touch_valid_q;
  logic [SetWidth-1:0] touch_set_q;
  logic [WayWidth-1:0] touch_way_q;
  logic                touch_tx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_valid_q <= 1'b0;
      touch_set_q   <= '0;
      touch_way_q   <= '0;
      touch_tx_q    <= 1'b0;
    end else begin
      touch_valid_q <= ld_hit_valid_i;
      if (ld_hit_valid_i) begin
        touch_set_q <= ld_hit_set_i;
        touch_way_q <= ld_hit_way_i;
        touch_tx_q  <= ld_hit_tx_i;
      end
    end
  end

  // unit under proof, with the read and write set clock never gated
  adl_line_state_t [NumSets-1:0][NumWays-1:0] line_state;
  adl_line_state_t [NumWays-1:0]              ld_state;
  adl_line_state_t [NumWays-1:0]              dr_d1_state;
  adl_line_state_t [NumWays-1:0]              snp_state;
  adl_line_state_t [FillNum-1:0][NumWays-1:0] fill_state;
  logic            [FillNum-1:0][LruBits-1:0] fill_lru;
  logic                                       ld_tag_gnt;
  logic            [NumWays-1:0]              ld_tag_hit_way;
  logic                                       dr_tag_gnt;
  logic            [NumWays-1:0]              dr_tag_hit_way;
  logic            [NumWays-1:0]              snp_tag_hit_way;
  logic                                       tag_starved;
  logic                                       fill_tag_rd_gnt;
  tag_row_t                                   fill_tag_rd_tags;
  logic                                       fill_tag_wr_gnt;
  logic            [        1:0]              tag_enables;

  adl_tag #(
      .Cfg(AdlBaseCfg)
  ) u_dut (
      .clk_i               (clk_i),
      .clk_rw_i            (clk_i),
      .rst_ni              (rst_ni),
      .ld_state_set_i      (ld_state_set_i),
      .ld_state_o          (ld_state),
      .dr_d1_state_set_i   (dr_d1_state_set_i),
      .dr_d1_state_o       (dr_d1_state),
      .snp_state_set_i     (snp_state_set_i),
      .snp_state_o         (snp_state),
      .fill_state_set_i    (fill_state_set_i),
      .fill_state_o        (fill_state),
      .fill_lru_o          (fill_lru),
      .ld_tag_req_i        (ld_tag_req_i),
      .ld_tag_set_i        (ld_tag_set_i),
      .ld_tag_gnt_o        (ld_tag_gnt),
      .ld_tag_line_i       (ld_tag_line_i),
      .ld_tag_hit_way_o    (ld_tag_hit_way),
      .ld_touch_valid_i    (touch_valid_q),
      .ld_touch_set_i      (touch_set_q),
      .ld_touch_way_i      (touch_way_q),
      .ld_touch_tx_i       (touch_tx_q),
      .dr_tag_req_i        (dr_tag_req_i),
      .dr_tag_set_i        (dr_tag_set_i),
      .dr_tag_line_i       (dr_tag_line_i),
      .dr_tag_hit_way_o    (dr_tag_hit_way),
      .dr_write_valid_i    (dr_write_valid_i),
      .dr_write_set_i      (dr_write_set_i),
      .dr_write_way_i      (dr_write_way_i),
      .dr_write_tx_i       (dr_write_tx_i),
      .snp_tag_req_i       (snp_tag_req_i),
      .snp_tag_set_i       (snp_tag_set_i),
      .snp_tag_line_i      (snp_tag_line_i),
      .snp_tag_hit_way_o   (snp_tag_hit_way),
      .snp_update_valid_i  (snp_update_valid_i),
      .snp_update_set_i    (snp_update_set_i),
      .snp_update_way_i    (snp_update_way_i),
      .snp_update_state_i  (snp_update_state_i),
      .tag_starved_o       (tag_starved),
      .fill_tag_rd_req_i   (fill_tag_rd_req_i),
      .fill_tag_rd_set_i   (fill_tag_rd_set_i),
      .fill_tag_rd_gnt_o   (fill_tag_rd_gnt),
      .fill_tag_rd_tags_o  (fill_tag_rd_tags),
      .fill_tag_wr_req_i   (fill_tag_wr_req_i),
      .fill_tag_wr_set_i   (fill_tag_wr_set_i),
      .fill_tag_wr_way_i   (fill_tag_wr_way_i),
      .fill_tag_wr_tag_i   (fill_tag_wr_tag_i),
      .fill_tag_wr_state_i (fill_tag_wr_state_i),
      .fill_tag_wr_r_i     (fill_tag_wr_r_i),
      .fill_tag_wr_gnt_o   (fill_tag_wr_gnt),
      .victim_inval_valid_i(victim_inval_valid_i),
      .victim_inval_set_i  (victim_inval_set_i),
      .victim_inval_way_i  (victim_inval_way_i),
      .clean_ack_valid_i   (clean_ack_valid_i),
      .clean_ack_set_i     (clean_ack_set_i),
      .clean_ack_way_i     (clean_ack_way_i),
      .tx_gang_clear_i     (tx_gang_clear_i),
      .tx_gang_inval_i     (tx_gang_inval_i),
      .tag_enables_o       (tag_enables)
  );

  // Every line as the readers see it. R includes the load touch reported in
  // this cycle, which the flops only take at the next edge.
  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        line_state[set][way] = '{
            mesi: u_dut.mesi_q[set][way], r: u_dut.r_cur[set][way], w: u_dut.w_q[set][way]
        };
      end
    end
  end

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  fv_assume u_reset_first (.cond_i(!first_q || !rst_ni));

  // the set held by both macro models, picked once by the solver
  logic     [SetWidth-1:0] watch_set;
  tag_row_t                copy0_word;
  tag_row_t                copy1_word;

  assign watch_set  = u_dut.u_copy1.gen_64x256.u_macro.watch_addr;
  assign copy0_word = u_dut.u_copy0.gen_64x256.u_macro.word_q;
  assign copy1_word = u_dut.u_copy1.gen_64x256.u_macro.word_q;

  fv_assume u_same_word (.cond_i(u_dut.u_copy0.gen_64x256.u_macro.watch_addr == watch_set));

  // fill engine contract: a tag write follows a fill read of its set with no
  // fill write between, and puts a tag that no other valid way of the set
  // holds in the row it read
  logic                held_q;
  logic [SetWidth-1:0] held_set_q;
  logic [ NumWays-1:0] install_clash;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= 1'b0;
      held_set_q <= '0;
    end else if (fill_tag_rd_gnt) begin
      held_q     <= 1'b1;
      held_set_q <= fill_tag_rd_set_i;
    end else if (fill_tag_wr_gnt) begin
      held_q <= 1'b0;
    end
  end

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      install_clash[w] = WayWidth'(w) != fill_tag_wr_way_i &&
                         line_state[fill_tag_wr_set_i][w].mesi != MesiI &&
                         fill_tag_rd_tags[w] == fill_tag_wr_tag_i;
    end
  end

  fv_assume u_fill_after_read (
      .cond_i(!fill_tag_wr_req_i || (held_q && fill_tag_wr_set_i == held_set_q))
  );
  fv_assume u_fill_new_line (.cond_i(!fill_tag_wr_gnt || install_clash == '0));
  fv_assume u_fill_valid_state (.cond_i(!fill_tag_wr_req_i || fill_tag_wr_state_i != MesiI));

  // Drain writes only hit E or M lines, and the two writes of a cycle name
  // different lines. Snoops only ask for S or I.
  logic [1:0] drain_owned;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      drain_owned[p] = !dr_write_valid_i[p] ||
                       line_state[dr_write_set_i[p]][dr_write_way_i[p]].mesi == MesiE ||
                       line_state[dr_write_set_i[p]][dr_write_way_i[p]].mesi == MesiM;
    end
  end

  fv_assume u_drain_owned (.cond_i(&drain_owned));
  fv_assume u_drain_apart (
      .cond_i(!(&dr_write_valid_i && dr_write_set_i[0] == dr_write_set_i[1] &&
                dr_write_way_i[0] == dr_write_way_i[1]))
  );
  fv_assume u_snoop_lowers (
      .cond_i(!snp_update_valid_i || snp_update_state_i == MesiS || snp_update_state_i == MesiI)
  );

  // Transaction contract: a load hits only a valid line that no victim
  // invalidate or snoop update to I removes in its read cycle, commit and
  // abort never meet, a W line has no clean copy in flight, a drain write
  // never meets a clean ack of its line, the pipe cancels a drain write to a
  // line that the snoop changes, and the snoop unit lowers a W line to S only
  // in the commit's second cycle.
  logic       hit_removed;
  logic [1:0] drain_acked;
  logic [1:0] drain_snooped;

  assign hit_removed =
      (victim_inval_valid_i && victim_inval_set_i == ld_hit_set_i &&
       victim_inval_way_i == ld_hit_way_i) ||
      (snp_update_valid_i && snp_update_state_i == MesiI && snp_update_set_i == ld_hit_set_i &&
       snp_update_way_i == ld_hit_way_i);

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      drain_acked[p] = dr_write_valid_i[p] && clean_ack_valid_i &&
                       dr_write_set_i[p] == clean_ack_set_i && dr_write_way_i[p] == clean_ack_way_i;
      drain_snooped[p] = dr_write_valid_i[p] && snp_update_valid_i &&
                         dr_write_set_i[p] == snp_update_set_i &&
                         dr_write_way_i[p] == snp_update_way_i;
    end
  end

  fv_assume u_touch_valid (
      .cond_i(!ld_hit_valid_i ||
              (line_state[ld_hit_set_i][ld_hit_way_i].mesi != MesiI && !hit_removed))
  );
  fv_assume u_gang_once (.cond_i(!(tx_gang_clear_i && tx_gang_inval_i)));
  fv_assume u_clean_not_written (
      .cond_i(!clean_ack_valid_i || !line_state[clean_ack_set_i][clean_ack_way_i].w)
  );
  fv_assume u_drain_not_acked (.cond_i(drain_acked == '0));
  fv_assume u_drain_not_snooped (.cond_i(drain_snooped == '0));
  fv_assume u_snoop_shared_written (
      .cond_i(!snp_update_valid_i || snp_update_state_i != MesiS ||
              !line_state[snp_update_set_i][snp_update_way_i].w || tx_gang_clear_i)
  );

  // one line is never held in two valid ways of a set, in either copy
  logic [NumWays-1:0][NumWays-1:0] twice;
  logic [NumWays-1:0]              copies_differ;

  always_comb begin
    for (int i = 0; i < NumWays; i++) begin
      for (int j = 0; j < NumWays; j++) begin
        twice[i][j] = i < j && line_state[watch_set][i].mesi != MesiI &&
                      line_state[watch_set][j].mesi != MesiI && copy1_word[i] == copy1_word[j];
      end
      copies_differ[i] = line_state[watch_set][i].mesi != MesiI && copy0_word[i] != copy1_word[i];
    end
  end

  fv_assert p_no_duplicate (
      .rst_ni(rst_ni),
      .cond_i(twice == '0)
  );

  fv_assert p_copies_agree (
      .rst_ni(rst_ni),
      .cond_i(copies_differ == '0)
  );

  // the held row is the stored row of its set until the next fill write,
  // which the induction needs alongside the properties above
  logic     fill_rd_q;
  tag_row_t held_row;

  assign fill_rd_q = u_dut.fill_rd_q;
  assign held_row  = fill_rd_q ? u_dut.copy1_rdata : u_dut.fill_row_q;

  fv_assert p_held_row (
      .rst_ni(rst_ni),
      .cond_i(!(held_q && held_set_q == watch_set) || held_row == copy1_word)
  );

  fv_assert p_held_read (
      .rst_ni(rst_ni),
      .cond_i(!fill_rd_q || held_q)
  );

  // W implies M, and R or W implies a valid line, on the lines of the
  // watched set, which the solver picks freely
  logic [NumWays-1:0] written_not_m;
  logic [NumWays-1:0] marked_invalid;
  logic [NumWays-1:0] marked;

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      written_not_m[way] = line_state[watch_set][way].w && line_state[watch_set][way].mesi != MesiM;
      marked_invalid[way] = (line_state[watch_set][way].r || line_state[watch_set][way].w) &&
                            line_state[watch_set][way].mesi == MesiI;
      marked[way] = line_state[watch_set][way].r || line_state[watch_set][way].w;
    end
  end

  fv_assert p_written_is_m (
      .rst_ni(rst_ni),
      .cond_i(written_not_m == '0)
  );

  fv_assert p_marked_is_valid (
      .rst_ni(rst_ni),
      .cond_i(marked_invalid == '0)
  );

  // after a commit or an abort edge no line of the watched set is marked,
  // and after an abort its lines that had W are invalid
  logic               gang_q;
  logic               inval_q;
  logic [NumWays-1:0] watch_written_q;
  logic [NumWays-1:0] watch_invalid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gang_q          <= 1'b0;
      inval_q         <= 1'b0;
      watch_written_q <= '0;
    end else begin
      gang_q  <= tx_gang_clear_i || tx_gang_inval_i;
      inval_q <= tx_gang_inval_i;
      for (int w = 0; w < NumWays; w++) begin
        watch_written_q[w] <= line_state[watch_set][w].w;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      watch_invalid[w] = line_state[watch_set][w].mesi == MesiI;
    end
  end

  fv_assert p_gang_clears (
      .rst_ni(rst_ni),
      .cond_i(!gang_q || marked == '0)
  );

  fv_assert p_abort_invalidates (
      .rst_ni(rst_ni),
      .cond_i(!inval_q || (watch_written_q & ~watch_invalid) == '0)
  );

  // reachability
  logic [NumWays-1:0] watch_valid;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      watch_valid[w] = line_state[watch_set][w].mesi != MesiI;
    end
  end

  fv_cover c_two_lines (
      .rst_ni(rst_ni),
      .cond_i($countones(watch_valid) >= 2)
  );

  fv_cover c_upgrade_in_place (
      .rst_ni(rst_ni),
      .cond_i(fill_tag_wr_gnt && fill_tag_wr_set_i == watch_set &&
              watch_valid[fill_tag_wr_way_i] &&
              fill_tag_rd_tags[fill_tag_wr_way_i] == fill_tag_wr_tag_i)
  );

  fv_cover c_abort_written (
      .rst_ni(rst_ni),
      .cond_i(inval_q && watch_written_q != '0)
  );

  fv_cover c_snoop_inval_owned (
      .rst_ni(rst_ni),
      .cond_i(snp_update_valid_i && snp_update_state_i == MesiI && snp_update_set_i == watch_set &&
              line_state[watch_set][snp_update_way_i].mesi == MesiM)
  );

  // a snoop update takes effect at the edge and is never undone by a writer
  // of the same cycle
  logic                           snoop_q;
  adl_mesi_e                      snoop_state_q;
  logic            [SetWidth-1:0] snoop_set_q;
  logic            [WayWidth-1:0] snoop_way_q;
  adl_line_state_t                snooped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_q       <= 1'b0;
      snoop_state_q <= MesiI;
      snoop_set_q   <= '0;
      snoop_way_q   <= '0;
    end else begin
      snoop_q       <= snp_update_valid_i;
      snoop_state_q <= snp_update_state_i;
      snoop_set_q   <= snp_update_set_i;
      snoop_way_q   <= snp_update_way_i;
    end
  end

  assign snooped = line_state[snoop_set_q][snoop_way_q];

  fv_assert p_snoop_inval (
      .rst_ni(rst_ni),
      .cond_i(!(snoop_q && snoop_state_q == MesiI) ||
              (snooped.mesi == MesiI && !snooped.r && !snooped.w))
  );

  fv_assert p_snoop_shared (
      .rst_ni(rst_ni),
      .cond_i(!(snoop_q && snoop_state_q == MesiS) ||
              snooped.mesi == MesiS || snooped.mesi == MesiI)
  );

  // Hit compares of the watched set. The drain and snoop state ports carry the
  // set of the compare line, and the load compare is checked with its state
  // port on either set.
  logic                ld_read_q;
  logic                dr_read_q;
  logic                snp_read_q;
  logic [SetWidth-1:0] ld_read_set_q;
  logic [SetWidth-1:0] copy1_read_set_q;

  // copy 1 order: snoop, fill write, fill read, drain
  assign dr_tag_gnt = dr_tag_req_i && !snp_tag_req_i && !fill_tag_wr_req_i && !fill_tag_rd_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_read_q        <= 1'b0;
      dr_read_q        <= 1'b0;
      snp_read_q       <= 1'b0;
      ld_read_set_q    <= '0;
      copy1_read_set_q <= '0;
    end else begin
      ld_read_q        <= ld_tag_req_i && ld_tag_gnt;
      dr_read_q        <= dr_tag_gnt;
      snp_read_q       <= snp_tag_req_i;
      ld_read_set_q    <= ld_tag_set_i;
      copy1_read_set_q <= snp_tag_req_i ? snp_tag_set_i : dr_tag_set_i;
    end
  end

  fv_assume u_drain_state_set (
      .cond_i(!dr_read_q || dr_d1_state_set_i == line_set(dr_tag_line_i))
  );
  fv_assume u_snoop_state_set (
      .cond_i(!snp_read_q || snp_state_set_i == line_set(snp_tag_line_i))
  );

  function automatic logic [NumWays-1:0] watched_hits(input logic [NumWays-1:0] valid,
                                                      input tag_row_t row,
                                                      input logic [LineAddrWidth-1:0] line);
    logic [NumWays-1:0] hits;
    for (int w = 0; w < NumWays; w++) begin
      hits[w] = valid[w] && row[w] == line_tag(line);
    end
    return hits;
  endfunction

  logic ld_watched;
  logic dr_watched;
  logic snp_watched;

  assign ld_watched = ld_read_q && ld_read_set_q == watch_set &&
                      line_set(ld_tag_line_i) == watch_set;
  assign dr_watched = dr_read_q && copy1_read_set_q == watch_set &&
                      line_set(dr_tag_line_i) == watch_set;
  assign snp_watched = snp_read_q && copy1_read_set_q == watch_set &&
                       line_set(snp_tag_line_i) == watch_set;

  fv_assert p_load_hit (
      .rst_ni(rst_ni),
      .cond_i(!(ld_watched && ld_state_set_i == watch_set) ||
              ld_tag_hit_way == watched_hits(watch_valid, copy0_word, ld_tag_line_i))
  );

  fv_assert p_load_other_set (
      .rst_ni(rst_ni),
      .cond_i(ld_state_set_i == line_set(ld_tag_line_i) || ld_tag_hit_way == '0)
  );

  fv_assert p_drain_hit (
      .rst_ni(rst_ni),
      .cond_i(!dr_watched ||
              dr_tag_hit_way == watched_hits(watch_valid, copy1_word, dr_tag_line_i))
  );

  fv_assert p_snoop_hit (
      .rst_ni(rst_ni),
      .cond_i(!snp_watched ||
              snp_tag_hit_way == watched_hits(watch_valid, copy1_word, snp_tag_line_i))
  );

  fv_cover c_load_hit (
      .rst_ni(rst_ni),
      .cond_i(ld_watched && ld_state_set_i == watch_set && ld_tag_hit_way != '0)
  );

  fv_cover c_drain_hit (
      .rst_ni(rst_ni),
      .cond_i(dr_watched && dr_tag_hit_way != '0)
  );

  fv_cover c_snoop_hit (
      .rst_ni(rst_ni),
      .cond_i(snp_watched && snp_tag_hit_way != '0)
  );

  // the read ports return the flops of the set they are given
  logic [FillNum-1:0] fill_read_ok;

  always_comb begin
    for (int f = 0; f < FillNum; f++) begin
      fill_read_ok[f] = fill_state[f] == line_state[fill_state_set_i[f]] &&
                        fill_lru[f] == u_dut.lru_cur[fill_state_set_i[f]];
    end
  end

  fv_assert p_read_load (.rst_ni(rst_ni), .cond_i(ld_state == line_state[ld_state_set_i]));
  fv_assert p_read_d1 (.rst_ni(rst_ni), .cond_i(dr_d1_state == line_state[dr_d1_state_set_i]));
  fv_assert p_read_snoop (.rst_ni(rst_ni), .cond_i(snp_state == line_state[snp_state_set_i]));
  fv_assert p_read_fill (.rst_ni(rst_ni), .cond_i(&fill_read_ok));

  // Shadow of R and the pseudo-LRU of the watched set, with each load hit
  // written at the end of its read cycle. R is cleared first by a gang
  // invalidate, gang clear, victim invalidate or snoop update to I, a fill
  // then writes its own R, and a transactional hit sets R last, so a hit on
  // the S copy of an upgrade whose tag is written in that cycle still joins
  // the read set. The pseudo-LRU takes the hit, drain 0, drain 1 and the
  // fill install in that order.
  function automatic logic [LruBits-1:0] plru_touch(input logic [LruBits-1:0] lru,
                                                    input logic [WayWidth-1:0] way);
    logic [LruBits-1:0] next;
    next = lru;
    next[0] = !way[2];
    next[1+way[2]] = !way[1];
    next[3+{way[2], way[1]}] = !way[0];
    return next;
  endfunction

  logic [NumWays-1:0] shadow_r_q;
  logic [NumWays-1:0] shadow_r_d;
  logic [LruBits-1:0] shadow_lru_q;
  logic [LruBits-1:0] shadow_lru_d;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      logic hit_tx;
      logic removed;
      logic installed;
      hit_tx = ld_hit_valid_i && ld_hit_tx_i && ld_hit_set_i == watch_set &&
               ld_hit_way_i == WayWidth'(w);
      removed = tx_gang_inval_i || tx_gang_clear_i ||
                (victim_inval_valid_i && victim_inval_set_i == watch_set &&
                 victim_inval_way_i == WayWidth'(w)) ||
                (snp_update_valid_i && snp_update_state_i == MesiI &&
                 snp_update_set_i == watch_set && snp_update_way_i == WayWidth'(w));
      installed = fill_tag_wr_gnt && fill_tag_wr_set_i == watch_set &&
                  fill_tag_wr_way_i == WayWidth'(w);
      if (removed) begin
        shadow_r_d[w] = 1'b0;
      end else if (installed) begin
        shadow_r_d[w] = fill_tag_wr_r_i || hit_tx;
      end else begin
        shadow_r_d[w] = shadow_r_q[w] || hit_tx;
      end
    end

    shadow_lru_d = shadow_lru_q;
    if (ld_hit_valid_i && ld_hit_set_i == watch_set) begin
      shadow_lru_d = plru_touch(shadow_lru_d, ld_hit_way_i);
    end
    for (int p = 0; p < 2; p++) begin
      if (dr_write_valid_i[p] && dr_write_set_i[p] == watch_set) begin
        shadow_lru_d = plru_touch(shadow_lru_d, dr_write_way_i[p]);
      end
    end
    if (fill_tag_wr_gnt && fill_tag_wr_set_i == watch_set) begin
      shadow_lru_d = plru_touch(shadow_lru_d, fill_tag_wr_way_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_r_q   <= '0;
      shadow_lru_q <= '0;
    end else begin
      shadow_r_q   <= shadow_r_d;
      shadow_lru_q <= shadow_lru_d;
    end
  end

  // the state the readers see equals the shadow, and so do the fill ports
  // when they carry the watched set
  logic [NumWays-1:0] watch_r;
  logic [FillNum-1:0] fill_shadow_ok;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      watch_r[w] = line_state[watch_set][w].r;
    end
    for (int f = 0; f < FillNum; f++) begin
      fill_shadow_ok[f] = fill_state_set_i[f] != watch_set || fill_lru[f] == shadow_lru_q;
      for (int w = 0; w < NumWays; w++) begin
        fill_shadow_ok[f] &= fill_state_set_i[f] != watch_set ||
                             fill_state[f][w].r == shadow_r_q[w];
      end
    end
  end

  fv_assert p_touch_r (.rst_ni(rst_ni), .cond_i(watch_r == shadow_r_q));
  fv_assert p_touch_lru (.rst_ni(rst_ni), .cond_i(u_dut.lru_cur[watch_set] == shadow_lru_q));
  fv_assert p_touch_fill_port (.rst_ni(rst_ni), .cond_i(&fill_shadow_ok));

  // Hits of the watched set whose read cycle also has a drain write or fill
  // install of the set, a gang edge, or the install of the hit line itself,
  // seen in the cycle the tag takes them
  logic hit_watch_q;
  logic hit_later_q;
  logic hit_gang_q;
  logic hit_installed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_watch_q     <= 1'b0;
      hit_later_q     <= 1'b0;
      hit_gang_q      <= 1'b0;
      hit_installed_q <= 1'b0;
    end else begin
      hit_watch_q <= ld_hit_valid_i && ld_hit_set_i == watch_set;
      hit_later_q <= (dr_write_valid_i[0] && dr_write_set_i[0] == watch_set) &&
                     (dr_write_valid_i[1] && dr_write_set_i[1] == watch_set) &&
                     fill_tag_wr_gnt && fill_tag_wr_set_i == watch_set;
      hit_gang_q <= ld_hit_tx_i && (tx_gang_clear_i || tx_gang_inval_i);
      hit_installed_q <= ld_hit_tx_i && !fill_tag_wr_r_i && fill_tag_wr_gnt &&
                         fill_tag_wr_set_i == ld_hit_set_i && fill_tag_wr_way_i == ld_hit_way_i;
    end
  end

  fv_cover c_touch_after_writes (.rst_ni(rst_ni), .cond_i(hit_watch_q && hit_later_q));
  fv_cover c_touch_after_gang (.rst_ni(rst_ni), .cond_i(hit_watch_q && hit_gang_q));
  fv_cover c_touch_on_install (.rst_ni(rst_ni), .cond_i(hit_watch_q && hit_installed_q));

endmodule
