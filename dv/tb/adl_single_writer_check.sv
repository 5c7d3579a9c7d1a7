module adl_single_writer_check
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter type fab_req_t = adl_fab_req_t,
    parameter type fab_fill_t = adl_fab_fill_t,
    parameter type fab_ack_t = adl_fab_ack_t,
    parameter type fab_snp_t = adl_fab_snp_t,
    parameter type fab_rsp_t = adl_fab_rsp_t,
    parameter type fab_dat_t = adl_fab_dat_t
) (
    input logic clk_i,
    input logic rst_ni,

    // fabric port
    input logic      req_valid_i,
    input fab_req_t  req_i,
    input logic      fill_valid_i,
    input fab_fill_t fill_i,
    input logic      ack_valid_i,
    input fab_ack_t  ack_i,
    input logic      snp_valid_i,
    input fab_snp_t  snp_i,
    input logic      rsp_valid_i,
    input fab_rsp_t  rsp_i,
    input logic      dat_valid_i,
    input fab_dat_t  dat_i,

    // tag installs
    input logic                              fill_tag_wr_gnt_i,
    input logic [SetWidth-1:0]               fill_tag_wr_set_i,
    input logic [WayWidth-1:0]               fill_tag_wr_way_i,
    input logic [TagWidth-1:0]               fill_tag_wr_tag_i,
    input logic [ NumWays-1:0][TagWidth-1:0] fill_tag_rd_tags_i,

    // state flops of adl_tag
    input adl_mesi_e [NumSets-1:0][NumWays-1:0] mesi_i,
    input logic      [NumSets-1:0][NumWays-1:0] r_i,
    input logic      [NumSets-1:0][NumWays-1:0] w_i,

    // transaction state
    input logic tx_active_i,
    input logic victim_hold_i
);

  localparam int unsigned FabricIds = 2 ** TxnIdWidth;
  localparam int unsigned SnoopIds = 2 ** SnoopIdWidth;

  logic dat_wb;
  logic dat_snp;

  assign dat_wb  = dat_valid_i && dat_i.op == DatWriteBack;
  assign dat_snp = dat_valid_i && dat_i.op == DatSnoop;

  // read and write sets, empty outside a transaction and its commit
  a_rw_outside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tx_active_i && !victim_hold_i |-> r_i == '0 && w_i == '0)
  else $error("R or W set outside a transaction");

  // A line is held E or M, and its data leaves as owner data, only while its
  // last fill granted E and no SNP_RSP or WR_BACK of the line has followed.
  // The grant record is an associative array, which takes no nonblocking
  // write, so one block updates it and registers every check on the state
  // before its edge; a violation is reported one cycle late.
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [NumWays-1:0][TagWidth-1:0] tag_row_t;

  bit                         unique_lines        [line_addr_t];
  line_addr_t                 read_lines          [  FabricIds];
  line_addr_t                 snoop_lines         [   SnoopIds];
  line_addr_t                 wb_lines            [  FabricIds];
  tag_row_t                   tag_rows            [    NumSets];
  logic       [FabricIds-1:0] wb_open;
  logic       [FabricIds-1:0] wb_owner;
  logic       [ SnoopIds-1:0] snoop_owner;
  logic       [ SnoopIds-1:0] snoop_granted;
  logic                       held_stale_q;
  logic                       wb_stale_q;
  logic                       snoop_stale_q;
  logic                       wb_beat_stale_q;
  logic                       snoop_beat_stale_q;
  line_addr_t                 stale_line_q;

  function automatic logic wb_owner_of(input line_addr_t line);
    logic found;
    found = 1'b0;
    for (int id = 0; id < int'(Cfg.WriteBackEntries); id++) begin
      found |= wb_open[id] && wb_owner[id] && wb_lines[id] == line;
    end
    return found;
  endfunction

  // verilator lint_off BLKSEQ
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unique_lines.delete();
      wb_open            <= '0;
      wb_owner           <= '0;
      snoop_owner        <= '0;
      snoop_granted      <= '0;
      held_stale_q       <= 1'b0;
      wb_stale_q         <= 1'b0;
      snoop_stale_q      <= 1'b0;
      wb_beat_stale_q    <= 1'b0;
      snoop_beat_stale_q <= 1'b0;
      stale_line_q       <= '0;
    end else begin
      automatic logic       held_stale = 1'b0;
      automatic line_addr_t held_line = '0;
      automatic line_addr_t snoop_line = snoop_lines[rsp_i.id];
      automatic logic       wb_sent = req_valid_i && (req_i.op == ReqWrBack || req_i.op == ReqWrClean);
      automatic logic       snoop_sent = rsp_valid_i && rsp_i.op == RspSnoop;
      automatic logic       snoop_owned = unique_lines.exists(snoop_line) ||
          wb_owner_of(snoop_line) || snoop_granted[rsp_i.id];

      // checks
      for (int set = 0; set < NumSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          automatic line_addr_t line = {tag_rows[set][way], SetWidth'(set)};
          if ((mesi_i[set][way] == MesiE || mesi_i[set][way] == MesiM) &&
              !unique_lines.exists(line)) begin
            held_stale = 1'b1;
            held_line  = line;
          end
        end
      end
      held_stale_q <= held_stale;
      wb_stale_q <= wb_sent && !unique_lines.exists(req_i.addr);
      snoop_stale_q <= snoop_sent && rsp_i.data && !snoop_owned;
      // a beat can leave in the cycle of its message
      if (wb_sent && req_i.id == dat_i.id) begin
        wb_beat_stale_q <= dat_wb && !unique_lines.exists(req_i.addr);
      end else begin
        wb_beat_stale_q <= dat_wb && !(wb_open[dat_i.id] && wb_owner[dat_i.id]);
      end
      if (snoop_sent && rsp_i.data && rsp_i.id == dat_i.id) begin
        snoop_beat_stale_q <= dat_snp && !snoop_owned;
      end else begin
        snoop_beat_stale_q <= dat_snp && !snoop_owner[dat_i.id];
      end
      if (held_stale) begin
        stale_line_q <= held_line;
      end else if (wb_sent) begin
        stale_line_q <= req_i.addr;
      end else begin
        stale_line_q <= snoop_line;
      end

      // grant record
      if (fill_valid_i) begin
        if (!fill_i.error && fill_i.state == MesiE) begin
          unique_lines[read_lines[fill_i.id]] = 1'b1;
        end else begin
          unique_lines.delete(read_lines[fill_i.id]);
        end
      end
      if (snoop_sent && rsp_i.data) begin
        snoop_owner[rsp_i.id] <= snoop_owned;
      end
      if (wb_sent) begin
        wb_open[req_i.id]  <= 1'b1;
        wb_owner[req_i.id] <= unique_lines.exists(req_i.addr);
        wb_lines[req_i.id] <= req_i.addr;
      end
      if (ack_valid_i) begin
        wb_open[ack_i.id] <= 1'b0;
      end
      if (snoop_sent) begin
        unique_lines.delete(snoop_line);
      end
      if (req_valid_i && req_i.op == ReqWrBack) begin
        unique_lines.delete(req_i.addr);
      end
      if (req_valid_i && (req_i.op == ReqRdShared || req_i.op == ReqRdUnique)) begin
        read_lines[req_i.id] <= req_i.addr;
      end
      // a write-back acknowledged while its snoop is in the pipe still answers with its data
      if (snp_valid_i) begin
        snoop_lines[snp_i.id]   <= snp_i.addr;
        snoop_granted[snp_i.id] <= unique_lines.exists(snp_i.addr) || wb_owner_of(snp_i.addr);
      end
      if (fill_tag_wr_gnt_i) begin
        tag_rows[fill_tag_wr_set_i] <= fill_tag_rd_tags_i;
        tag_rows[fill_tag_wr_set_i][fill_tag_wr_way_i] <= fill_tag_wr_tag_i;
      end
    end
  end
  // verilator lint_on BLKSEQ

  a_single_writer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_stale_q)
  else $error("line %0h held E or M without a unique grant", stale_line_q);

  a_single_writer_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_stale_q)
  else $error("write-back of line %0h without a unique grant", stale_line_q);

  a_single_writer_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !snoop_stale_q)
  else $error("snoop data of line %0h without a unique grant or an owner write-back", stale_line_q);

  a_single_writer_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !wb_beat_stale_q && !snoop_beat_stale_q)
  else $error("DAT out beat whose message was sent without ownership");

endmodule
