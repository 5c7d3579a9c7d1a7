`timescale 1ns / 10ps

module gls_tb;

  parameter integer SigBuild = 0;

  localparam [31:0] IdValue = 32'h4144_4C10;
  localparam [31:0] BuildValue = SigBuild ? 32'h0078_6631 : 32'h0078_6630;
  localparam integer NumLines = 25;
  localparam integer SetLines = 16;
  localparam [5:0] VictimSet = 6'd40;
  localparam integer WaitLimit = 3000;
  localparam integer NumOutputs = 22;
  localparam integer NumControls = 15;
  localparam integer QueueSize = 16;

  // encodings
  localparam [1:0] CtrlBegin = 2'd0, CtrlCommit = 2'd1, CtrlFence = 2'd3;
  localparam [1:0] StatusOk = 2'd0, StatusError = 2'd2;
  localparam [2:0] CauseNone = 3'd0, CauseConflict = 3'd1, CauseInterrupt = 3'd6;
  localparam [1:0] ReqRdShared = 2'd0, ReqRdUnique = 2'd1, ReqWrBack = 2'd2;
  localparam [1:0] MesiI = 2'd0, MesiS = 2'd1, MesiE = 2'd2;
  localparam SnpShared = 1'b0, SnpInval = 1'b1;
  localparam RspCompAck = 1'b1;
  localparam DatWriteBack = 1'b0;

  // register offsets
  localparam [11:0] RegId = 12'h000, RegBuild = 12'h004, RegStatus = 12'h008;
  localparam [11:0] RegControl = 12'h00c, RegFillError = 12'h010;
  localparam [11:0] RegLastAbort = 12'h014, RegLastAbortLine = 12'h018;
  localparam [11:0] RegAbortsConflict = 12'h020, RegAbortsInterrupt = 12'h034, RegCommits = 12'h038;
  localparam [11:0] RegLoads = 12'h03c, RegStores = 12'h040, RegStoreDrops = 12'h050;
  localparam [11:0] RegFillErrors = 12'h054, RegCycles = 12'h05c, RegUnmapped = 12'h060;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  always #5 clk = ~clk;

  // core port
  reg          ld_req_valid = 1'b0;
  reg  [ 54:0] ld_req = 55'd0;
  wire         ld_req_ready;
  wire         ld_rsp_valid;
  wire [ 70:0] ld_rsp;
  reg          st_req_valid = 1'b0;
  reg  [112:0] st_req = 113'd0;
  wire         st_req_ready;
  reg          ctrl_req_valid = 1'b0;
  reg  [  9:0] ctrl_req = 10'd0;
  wire         ctrl_req_ready;
  wire         ctrl_rsp_valid;
  wire [ 15:0] ctrl_rsp;
  wire         abort_valid;
  reg          abort_ready = 1'b0;
  wire [  2:0] abort_status;
  reg          irq = 1'b0;

  // fabric port
  wire         link_ready;
  reg          hn_link_ready = 1'b0;
  wire         req_valid;
  wire [ 43:0] req;
  reg          req_credit = 1'b0;
  reg          fill_valid = 1'b0;
  reg  [518:0] fill = 519'd0;
  wire         fill_credit;
  reg          ack_valid = 1'b0;
  reg  [  3:0] ack = 4'd0;
  wire         ack_credit;
  reg          snp_valid = 1'b0;
  reg  [ 43:0] snp = 44'd0;
  wire         snp_credit;
  wire         rsp_valid;
  wire [  7:0] rsp;
  reg          rsp_credit = 1'b0;
  wire         dat_valid;
  wire [516:0] dat;
  reg          dat_wb_credit = 1'b0;
  reg          dat_snp_credit = 1'b0;

  // apb
  reg          psel = 1'b0;
  reg          penable = 1'b0;
  reg          pwrite = 1'b0;
  reg  [ 11:0] paddr = 12'd0;
  reg  [ 31:0] pwdata = 32'd0;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;

  adl_l1 u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ld_req_valid_i(ld_req_valid),
      .ld_req_ready_o(ld_req_ready),
      .ld_req_i(ld_req),
      .ld_rsp_valid_o(ld_rsp_valid),
      .ld_rsp_o(ld_rsp),
      .st_req_valid_i(st_req_valid),
      .st_req_ready_o(st_req_ready),
      .st_req_i(st_req),
      .ctrl_req_valid_i(ctrl_req_valid),
      .ctrl_req_ready_o(ctrl_req_ready),
      .ctrl_req_i(ctrl_req),
      .ctrl_rsp_valid_o(ctrl_rsp_valid),
      .ctrl_rsp_o(ctrl_rsp),
      .abort_valid_o(abort_valid),
      .abort_ready_i(abort_ready),
      .abort_o(abort_status),
      .irq_i(irq),
      .link_ready_o(link_ready),
      .hn_link_ready_i(hn_link_ready),
      .req_valid_o(req_valid),
      .req_o(req),
      .req_credit_i(req_credit),
      .fill_valid_i(fill_valid),
      .fill_i(fill),
      .fill_credit_o(fill_credit),
      .ack_valid_i(ack_valid),
      .ack_i(ack),
      .ack_credit_o(ack_credit),
      .snp_valid_i(snp_valid),
      .snp_i(snp),
      .snp_credit_o(snp_credit),
      .rsp_valid_o(rsp_valid),
      .rsp_o(rsp),
      .rsp_credit_i(rsp_credit),
      .dat_valid_o(dat_valid),
      .dat_o(dat),
      .dat_wb_credit_i(dat_wb_credit),
      .dat_snp_credit_i(dat_snp_credit),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr)
  );

  // bookkeeping
  integer errors = 0;
  integer cycle = 0;
  integer macro_faults = 0;
  integer macro_faults_early = 0;
  integer checks = 0;
  integer i;
  string step = "power-on";
  string state_prefix = "unknown_";

  initial void'($value$plusargs("state_prefix=%s", state_prefix));

  always @(posedge clk) cycle = cycle + 1;

  task automatic fail(input string message);
    begin
      errors = errors + 1;
      $display("gls: ERROR cycle %0d (%0s): %0s", cycle, step, message);
      if (errors >= 20) begin
        $display("gls: too many errors, stopping");
        summary();
      end
    end
  endtask

  task automatic expect_equal(input string what, input [511:0] seen, input [511:0] expected);
    begin
      checks = checks + 1;
      if (seen !== expected) fail($sformatf("%0s is %0h, expected %0h", what, seen, expected));
    end
  endtask

  // Before the first reset edge has released the block, macro controls come
  // from unknown flops, which is expected and only counted.
  reg released = 1'b0;

  task automatic macro_fault(input string message);
    begin
      if (!released) begin
        macro_faults_early = macro_faults_early + 1;
      end else begin
        macro_faults = macro_faults + 1;
        fail({"macro access with an unknown control: ", message});
      end
    end
  endtask

  // lines, home-node memory and the value the core must read
  reg [511:0] home_mem[0:NumLines-1];
  reg [511:0] core_view[0:NumLines-1];

  // lines from SetLines on share one set, so that they can fill its eight ways and evict
  function automatic [37:0] line_of(input integer index);
    if (index < SetLines) line_of = {20'h5A3C1, 8'(index * 7 + 3), 4'h0, 6'(index)};
    else line_of = {20'h5A3C2, 8'(index * 13 + 5), 4'h1, VictimSet};
  endfunction

  function automatic integer index_of(input [37:0] line);
    integer n;
    begin
      index_of = -1;
      for (n = 0; n < NumLines; n = n + 1) if (line_of(n) == line) index_of = n;
    end
  endfunction

  function automatic [511:0] initial_line(input integer index);
    integer k;
    begin
      for (k = 0; k < 64; k = k + 1) initial_line[8*k+:8] = 8'(index * 37 + k * 11 + 1);
    end
  endfunction

  function automatic [40:0] dw_addr(input integer index, input integer dw);
    dw_addr = {line_of(index), 3'(dw)};
  endfunction

  initial begin
    for (i = 0; i < NumLines; i = i + 1) begin
      home_mem[i] = initial_line(i);
      core_view[i] = initial_line(i);
    end
  end

  // output checks
  // Control outputs must be known from the reset on. From link-up on every
  // output bit must be known, payloads included, whether their valid is set or not.
  reg control_check = 1'b0;
  reg payload_check = 1'b0;
  integer x_cycles[0:NumOutputs-1];
  integer x_first[0:NumOutputs-1];
  integer x_with_valid[0:NumOutputs-1];
  string output_name[0:NumOutputs-1];

  initial begin
    for (i = 0; i < NumOutputs; i = i + 1) begin
      x_cycles[i] = 0;
      x_first[i] = -1;
      x_with_valid[i] = 0;
    end
  end

  task automatic check_known(input integer index, input string name, input [519:0] value, input valid);
    begin
      output_name[index] = name;
      if (^value === 1'bx) begin
        if (x_cycles[index] == 0) begin
          x_first[index] = cycle;
          if (index < NumControls) fail($sformatf("%0s is %b", name, value[0]));
          else fail($sformatf("%0s is unknown with its valid %0s: %0h", name, valid ? "set" : "clear", value));
        end
        x_cycles[index] = x_cycles[index] + 1;
        if (valid) x_with_valid[index] = x_with_valid[index] + 1;
      end
    end
  endtask

  always @(negedge clk) begin
    if (control_check) begin
      check_known(0, "ld_req_ready_o", ld_req_ready, 1'b1);
      check_known(1, "ld_rsp_valid_o", ld_rsp_valid, 1'b1);
      check_known(2, "st_req_ready_o", st_req_ready, 1'b1);
      check_known(3, "ctrl_req_ready_o", ctrl_req_ready, 1'b1);
      check_known(4, "ctrl_rsp_valid_o", ctrl_rsp_valid, 1'b1);
      check_known(5, "abort_valid_o", abort_valid, 1'b1);
      check_known(6, "link_ready_o", link_ready, 1'b1);
      check_known(7, "req_valid_o", req_valid, 1'b1);
      check_known(8, "fill_credit_o", fill_credit, 1'b1);
      check_known(9, "ack_credit_o", ack_credit, 1'b1);
      check_known(10, "snp_credit_o", snp_credit, 1'b1);
      check_known(11, "rsp_valid_o", rsp_valid, 1'b1);
      check_known(12, "dat_valid_o", dat_valid, 1'b1);
      check_known(13, "pready_o", pready, 1'b1);
      check_known(14, "pslverr_o", pslverr, 1'b1);
    end
    if (payload_check) begin
      check_known(15, "ld_rsp_o", ld_rsp, ld_rsp_valid === 1'b1);
      check_known(16, "ctrl_rsp_o", ctrl_rsp, ctrl_rsp_valid === 1'b1);
      check_known(17, "abort_o", abort_status, abort_valid === 1'b1);
      check_known(18, "req_o", req, req_valid === 1'b1);
      check_known(19, "rsp_o", rsp, rsp_valid === 1'b1);
      check_known(20, "dat_o", dat, dat_valid === 1'b1);
      check_known(21, "prdata_o", prdata, psel && penable);
    end
  end

  // reset window
  // While rst_n is low every ready, valid and credit output and link_ready_o
  // must be low, and until edge 2 after the release the readies stay low.
  reg in_reset = 1'b0;
  integer since_release = 0;

  task automatic check_quiet(input string when);
    begin
      if ({ld_req_ready, st_req_ready, ctrl_req_ready, pready} !== 4'b0)
        fail($sformatf("a ready is not low %0s (load %b store %b control %b apb %b)", when, ld_req_ready,
                       st_req_ready, ctrl_req_ready, pready));
      if (link_ready !== 1'b0) fail($sformatf("link_ready_o is %b %0s", link_ready, when));
    end
  endtask

  always @(negedge clk) begin
    if (in_reset) begin
      check_quiet("during reset");
      if ({ld_rsp_valid, ctrl_rsp_valid, abort_valid, req_valid, rsp_valid, dat_valid} !== 6'b0)
        fail("a valid output is not low during reset");
      if ({fill_credit, ack_credit, snp_credit} !== 3'b0) fail("a credit output is not low during reset");
    end
  end

  // home node
  // Reads are granted from home_mem a few cycles after their REQ, E unless the
  // sequence asks for an S grant or an errored fill of the line. Write-backs
  // and snoop data land in home_mem, and every credit is returned.
  reg [3:0] req_owed, rsp_owed, wb_owed, snp_data_owed;
  integer req_credits, rsp_credits, wb_credits, snp_data_credits;
  integer fill_credits, ack_credits, snp_credits;
  integer fill_count, fill_head;
  reg [37:0] fill_line[0:QueueSize-1];
  reg [3:0] fill_id[0:QueueSize-1];
  reg [1:0] fill_op[0:QueueSize-1];
  integer fill_due[0:QueueSize-1];
  reg [7:0] comp_ack_wait;
  reg [15:0] write_back_open;
  reg [15:0] write_back_data;
  reg [37:0] write_back_line[0:15];
  reg [1:0] write_back_op[0:15];
  integer ack_count, ack_head;
  reg [3:0] ack_queue[0:QueueSize-1];
  integer reads_seen, write_backs_seen;

  // grants and write-backs per line
  reg grant_shared[0:NumLines-1];
  reg error_next[0:NumLines-1];
  integer reads_of[0:NumLines-1];
  reg [1:0] read_op[0:NumLines-1];
  reg [1:0] grant_of[0:NumLines-1];
  integer shared_grants, error_fills, error_fills_counted;
  reg check_write_back_data = 1'b0;
  integer write_back_beats;
  integer last_write_back;
  reg [1:0] last_write_back_op;

  // snoops asked for by the sequence
  reg snoop_wanted = 1'b0;
  reg snoop_op;
  reg snoop_tx;
  reg [37:0] snoop_line;
  reg [3:0] snoop_id = 4'd0;
  integer snoop_sent_cycle;
  reg snoop_answered;
  reg [1:0] snoop_state;
  reg snoop_has_data;
  reg snoop_data_seen;
  reg [511:0] snoop_data;

  task automatic home_reset;
    begin
      hn_link_ready = 1'b0;
      req_credit = 1'b0;
      rsp_credit = 1'b0;
      dat_wb_credit = 1'b0;
      dat_snp_credit = 1'b0;
      fill_valid = 1'b0;
      ack_valid = 1'b0;
      snp_valid = 1'b0;
      req_owed = 4'd4;
      rsp_owed = 4'd4;
      wb_owed = 4'd2;
      snp_data_owed = 4'd2;
      req_credits = 0;
      rsp_credits = 0;
      wb_credits = 0;
      snp_data_credits = 0;
      fill_credits = 0;
      ack_credits = 0;
      snp_credits = 0;
      fill_count = 0;
      fill_head = 0;
      comp_ack_wait = 8'd0;
      write_back_open = 16'd0;
      write_back_data = 16'd0;
      ack_count = 0;
      ack_head = 0;
      snoop_wanted = 1'b0;
      snoop_answered = 1'b0;
      snoop_data_seen = 1'b0;
      error_fills_counted = 0;
    end
  endtask

  initial begin
    home_reset();
    reads_seen = 0;
    write_backs_seen = 0;
    shared_grants = 0;
    error_fills = 0;
    write_back_beats = 0;
    last_write_back = -1;
    for (i = 0; i < NumLines; i = i + 1) begin
      grant_shared[i] = 1'b0;
      error_next[i] = 1'b0;
      reads_of[i] = 0;
    end
  end

  function automatic home_idle;
    home_idle = fill_count == 0 && comp_ack_wait == 8'd0 && write_back_open == 16'd0 && ack_count == 0 &&
                !snoop_wanted;
  endfunction

  always @(negedge clk) begin : home
    integer index;
    integer slot;
    if (rst_n && !in_reset) begin
      // credits from the block
      if (fill_credit === 1'b1) fill_credits = fill_credits + 1;
      if (ack_credit === 1'b1) ack_credits = ack_credits + 1;
      if (snp_credit === 1'b1) snp_credits = snp_credits + 1;
      if (fill_credits > 2) fail("more than 2 fill credits returned");
      if (ack_credits > 4) fail("more than 4 WB_ACK credits returned");
      if (snp_credits > 4) fail("more than 4 snoop credits returned");

      // REQ
      if (req_valid === 1'b1) begin
        req_credits = req_credits - 1;
        if (req_credits < 0) fail("REQ sent without a credit");
        req_owed = req_owed + 1;
        index = index_of(req[37:0]);
        if (index < 0) fail($sformatf("REQ for an unknown line %0h", req[37:0]));
        case (req[43:42])
          ReqRdShared, ReqRdUnique: begin
            reads_seen = reads_seen + 1;
            if (req[41:38] > 4'd7) fail($sformatf("read with MSHR id %0d", req[41:38]));
            if (index >= 0) begin
              reads_of[index] = reads_of[index] + 1;
              read_op[index] = req[43:42];
            end
            slot = (fill_head + fill_count) % QueueSize;
            fill_line[slot] = req[37:0];
            fill_id[slot] = req[41:38];
            fill_op[slot] = req[43:42];
            fill_due[slot] = cycle + 6;
            fill_count = fill_count + 1;
          end
          default: begin
            write_backs_seen = write_backs_seen + 1;
            if (req[41:38] > 4'd3 || write_back_open[req[41:38]])
              fail($sformatf("write-back with id %0d in use", req[41:38]));
            write_back_open[req[41:38]] = 1'b1;
            write_back_line[req[41:38]] = req[37:0];
            write_back_op[req[41:38]] = req[43:42];
          end
        endcase
      end

      // RSP out
      if (rsp_valid === 1'b1) begin
        rsp_credits = rsp_credits - 1;
        if (rsp_credits < 0) fail("RSP sent without a credit");
        rsp_owed = rsp_owed + 1;
        if (rsp[7] == RspCompAck) begin
          if (!comp_ack_wait[rsp[6:3]]) fail($sformatf("COMP_ACK for MSHR %0d without a fill", rsp[6:3]));
          comp_ack_wait[rsp[6:3]] = 1'b0;
        end else begin
          if (snoop_answered || rsp[6:3] != snoop_id) fail($sformatf("unexpected SNP_RSP id %0d", rsp[6:3]));
          snoop_answered = 1'b1;
          snoop_state = rsp[2:1];
          snoop_has_data = rsp[0];
        end
      end

      // DAT out
      if (dat_valid === 1'b1) begin
        if (dat[516] == DatWriteBack) begin
          wb_credits = wb_credits - 1;
          if (wb_credits < 0) fail("write-back data sent without a credit");
          wb_owed = wb_owed + 1;
          if (!write_back_open[dat[515:512]] || write_back_data[dat[515:512]])
            fail($sformatf("write-back data for id %0d without its request", dat[515:512]));
          write_back_data[dat[515:512]] = 1'b1;
          index = index_of(write_back_line[dat[515:512]]);
          last_write_back = index;
          last_write_back_op = write_back_op[dat[515:512]];
          if (check_write_back_data && index >= 0) begin
            write_back_beats = write_back_beats + 1;
            if (dat[511:0] !== core_view[index])
              fail($sformatf("write-back data of line %0d is %0h, expected %0h", index, dat[511:0], core_view[index]));
          end
          if (index >= 0) home_mem[index] = dat[511:0];
          slot = (ack_head + ack_count) % QueueSize;
          ack_queue[slot] = dat[515:512];
          ack_count = ack_count + 1;
        end else begin
          snp_data_credits = snp_data_credits - 1;
          if (snp_data_credits < 0) fail("snoop data sent without a credit");
          snp_data_owed = snp_data_owed + 1;
          if (!snoop_answered || !snoop_has_data || snoop_data_seen || dat[515:512] != snoop_id)
            fail($sformatf("unexpected snoop data id %0d", dat[515:512]));
          snoop_data_seen = 1'b1;
          snoop_data = dat[511:0];
          index = index_of(snoop_line);
          if (index >= 0) home_mem[index] = dat[511:0];
        end
      end

      // fills
      // An errored fill carries an S state and inverted data, which the block must ignore.
      fill_valid = 1'b0;
      if (fill_count > 0 && fill_credits > 0 && cycle >= fill_due[fill_head]) begin
        index = index_of(fill_line[fill_head]);
        fill_valid = 1'b1;
        if (index < 0) begin
          fill = {fill_id[fill_head], MesiE, 1'b0, 512'd0};
        end else if (error_next[index]) begin
          fill = {fill_id[fill_head], MesiS, 1'b1, ~home_mem[index]};
          error_next[index] = 1'b0;
          error_fills = error_fills + 1;
          error_fills_counted = error_fills_counted + 1;
          grant_of[index] = MesiI;
        end else if (fill_op[fill_head] == ReqRdShared && grant_shared[index]) begin
          fill = {fill_id[fill_head], MesiS, 1'b0, home_mem[index]};
          shared_grants = shared_grants + 1;
          grant_of[index] = MesiS;
        end else begin
          fill = {fill_id[fill_head], MesiE, 1'b0, home_mem[index]};
          grant_of[index] = MesiE;
        end
        comp_ack_wait[fill_id[fill_head]] = 1'b1;
        fill_credits = fill_credits - 1;
        fill_head = (fill_head + 1) % QueueSize;
        fill_count = fill_count - 1;
      end

      // WB_ACK
      ack_valid = 1'b0;
      if (ack_count > 0 && ack_credits > 0) begin
        ack_valid = 1'b1;
        ack = ack_queue[ack_head];
        write_back_open[ack_queue[ack_head]] = 1'b0;
        write_back_data[ack_queue[ack_head]] = 1'b0;
        ack_credits = ack_credits - 1;
        ack_head = (ack_head + 1) % QueueSize;
        ack_count = ack_count - 1;
      end

      // snoops
      snp_valid = 1'b0;
      if (snoop_wanted && snp_credits > 0 && link_ready === 1'b1 && hn_link_ready) begin
        snp_valid = 1'b1;
        snp = {snoop_op, snoop_id, snoop_tx, snoop_line};
        snp_credits = snp_credits - 1;
        snoop_wanted = 1'b0;
        snoop_sent_cycle = cycle;
      end

      // credits to the block, one pulse per cycle and channel
      req_credit = 1'b0;
      rsp_credit = 1'b0;
      dat_wb_credit = 1'b0;
      dat_snp_credit = 1'b0;
      if (hn_link_ready && link_ready === 1'b1) begin
        if (req_owed != 0) begin
          req_credit = 1'b1;
          req_owed = req_owed - 1;
          req_credits = req_credits + 1;
        end
        if (rsp_owed != 0) begin
          rsp_credit = 1'b1;
          rsp_owed = rsp_owed - 1;
          rsp_credits = rsp_credits + 1;
        end
        if (wb_owed != 0) begin
          dat_wb_credit = 1'b1;
          wb_owed = wb_owed - 1;
          wb_credits = wb_credits + 1;
        end
        if (snp_data_owed != 0) begin
          dat_snp_credit = 1'b1;
          snp_data_owed = snp_data_owed - 1;
          snp_data_credits = snp_data_credits + 1;
        end
      end

      hn_link_ready = 1'b1;
    end
  end

  // core side
  reg [63:0] load_pending = 64'd0;
  reg [63:0] load_done = 64'd0;
  reg [63:0] load_data[0:63];
  reg load_error[0:63];
  reg ctrl_done = 1'b0;
  reg [15:0] ctrl_result;
  reg abort_seen = 1'b0;
  reg [2:0] abort_cause;
  integer abort_cycle;
  integer loads_counted = 0;
  integer stores_counted = 0;
  integer commits_counted = 0;

  always @(negedge clk) begin
    if (rst_n && !in_reset) begin
      if (ld_rsp_valid === 1'b1) begin
        if (!load_pending[ld_rsp[70:65]]) fail($sformatf("response to load %0d, which is not pending", ld_rsp[70:65]));
        load_pending[ld_rsp[70:65]] = 1'b0;
        load_done[ld_rsp[70:65]] = 1'b1;
        load_data[ld_rsp[70:65]] = ld_rsp[64:1];
        load_error[ld_rsp[70:65]] = ld_rsp[0];
      end
      if (ctrl_rsp_valid === 1'b1) begin
        if (ctrl_done) fail("control response without an operation");
        ctrl_done = 1'b1;
        ctrl_result = ctrl_rsp;
      end
      if (abort_valid === 1'b1 && abort_ready) begin
        if (abort_seen) fail("second abort report");
        abort_seen = 1'b1;
        abort_cause = abort_status;
        abort_cycle = cycle;
      end
    end
  end

  // a wait that runs out ends the run
  task automatic wait_cycle(input string what, inout integer waited);
    begin
      waited = waited + 1;
      if (waited > WaitLimit) begin
        fail({"timed out waiting for ", what});
        summary();
      end
      @(negedge clk);
    end
  endtask

  task automatic load_issue(input [5:0] id, input integer index, input integer dw);
    integer waited;
    begin
      load_pending[id] = 1'b1;
      load_done[id] = 1'b0;
      ld_req = {id, dw_addr(index, dw), 8'hff};
      ld_req_valid = 1'b1;
      waited = 0;
      while (ld_req_ready !== 1'b1) begin
        wait_cycle("ld_req_ready_o", waited);
      end
      @(negedge clk);
      ld_req_valid = 1'b0;
      loads_counted = loads_counted + 1;
    end
  endtask

  task automatic load_check(input [5:0] id, input integer index, input integer dw);
    integer waited;
    begin
      waited = 0;
      while (!load_done[id]) begin
        wait_cycle($sformatf("the response to load %0d", id), waited);
      end
      if (load_error[id]) fail($sformatf("load %0d answered with error", id));
      expect_equal($sformatf("load %0d of line %0d doubleword %0d", id, index, dw), load_data[id],
                   core_view[index][64*dw+:64]);
    end
  endtask

  task automatic load_check_error(input [5:0] id);
    integer waited;
    begin
      waited = 0;
      while (!load_done[id]) begin
        wait_cycle($sformatf("the response to load %0d", id), waited);
      end
      checks = checks + 1;
      if (load_error[id] !== 1'b1) fail($sformatf("load %0d answered without error after an errored fill", id));
    end
  endtask

  task automatic load(input [5:0] id, input integer index, input integer dw);
    begin
      load_issue(id, index, dw);
      load_check(id, index, dw);
    end
  endtask

  task automatic store(input integer index, input integer dw, input [63:0] data, input [7:0] be);
    integer waited;
    integer k;
    begin
      st_req = {dw_addr(index, dw), data, be};
      st_req_valid = 1'b1;
      waited = 0;
      while (st_req_ready !== 1'b1) begin
        wait_cycle("st_req_ready_o", waited);
      end
      @(negedge clk);
      st_req_valid = 1'b0;
      stores_counted = stores_counted + 1;
      for (k = 0; k < 8; k = k + 1) if (be[k]) core_view[index][64*dw+8*k+:8] = data[8*k+:8];
    end
  endtask

  task automatic control(input [1:0] op, output [15:0] result);
    integer waited;
    begin
      ctrl_done = 1'b0;
      ctrl_req = {op, 8'h00};
      ctrl_req_valid = 1'b1;
      waited = 0;
      while (ctrl_req_ready !== 1'b1) begin
        wait_cycle("ctrl_req_ready_o", waited);
      end
      @(negedge clk);
      ctrl_req_valid = 1'b0;
      waited = 0;
      while (!ctrl_done) begin
        wait_cycle("a control response", waited);
      end
      result = ctrl_result;
      ctrl_done = 1'b0;
    end
  endtask

  task automatic control_expect(input [1:0] op, input [1:0] status, input [2:0] depth);
    reg [15:0] result;
    begin
      control(op, result);
      checks = checks + 1;
      if (op == CtrlCommit && result === {StatusOk, 3'd0, CauseNone, 8'h00}) commits_counted = commits_counted + 1;
      if (result !== {status, depth, CauseNone, 8'h00})
        fail($sformatf("control op %0d answered %0h, expected status %0d depth %0d", op, result, status, depth));
    end
  endtask

  integer apb_cycle;

  task automatic apb_access(input write, input [11:0] address, input [31:0] write_data, output [31:0] data,
                            output error);
    integer waited;
    begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = address;
      pwdata = write_data;
      @(negedge clk);
      penable = 1'b1;
      waited = 0;
      while (pready !== 1'b1) begin
        wait_cycle("pready_o", waited);
      end
      data = prdata;
      error = pslverr;
      apb_cycle = cycle;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  task automatic apb_read(input [11:0] address, output [31:0] data);
    reg error;
    begin
      apb_access(1'b0, address, 32'd0, data, error);
      if (error !== 1'b0) fail($sformatf("pslverr_o is %b reading %0h", error, address));
    end
  endtask

  task automatic apb_write(input [11:0] address, input [31:0] data);
    reg [31:0] unused;
    reg error;
    begin
      apb_access(1'b1, address, data, unused, error);
      checks = checks + 1;
      if (error !== 1'b0) fail($sformatf("pslverr_o is %b writing %0h", error, address));
    end
  endtask

  // an access that must be refused, and a refused read returns 0
  task automatic apb_expect_error(input write, input [11:0] address, input [31:0] write_data);
    reg [31:0] data;
    reg error;
    begin
      apb_access(write, address, write_data, data, error);
      checks = checks + 1;
      if (error !== 1'b1)
        fail($sformatf("pslverr_o is %b for a %0s of %03h", error, write ? "write" : "read", address));
      if (!write) expect_equal($sformatf("refused read of %03h", address), data, 32'd0);
    end
  endtask

  task automatic apb_expect(input [11:0] address, input [31:0] expected);
    reg [31:0] data;
    begin
      apb_read(address, data);
      expect_equal($sformatf("register %03h", address), data, expected);
    end
  endtask

  task automatic snoop(input op, input tx, input integer index);
    integer waited;
    begin
      snoop_id = snoop_id + 4'd1;
      snoop_op = op;
      snoop_tx = tx;
      snoop_line = line_of(index);
      snoop_answered = 1'b0;
      snoop_data_seen = 1'b0;
      snoop_wanted = 1'b1;
      waited = 0;
      while (snoop_wanted || !snoop_answered || (snoop_has_data && !snoop_data_seen)) begin
        wait_cycle("a snoop response", waited);
      end
      if (waited > 12) fail($sformatf("snoop took %0d cycles", waited));
    end
  endtask

  task automatic wait_idle;
    integer waited;
    begin
      waited = 0;
      while (load_pending != 64'd0 || !home_idle() || st_req_ready !== 1'b1) begin
        wait_cycle("the block and the home node to go idle", waited);
      end
      repeat (4) @(negedge clk);
    end
  endtask

  // reset
  // rst_n falls and rises away from the clock edges, as an asynchronous reset does.
  task automatic reset_block(input integer cycles);
    begin
      @(posedge clk);
      #2;
      rst_n = 1'b0;
      in_reset = 1'b1;
      home_reset();
      ld_req_valid = 1'b0;
      st_req_valid = 1'b0;
      ctrl_req_valid = 1'b0;
      abort_ready = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      load_pending = 64'd0;
      ctrl_done = 1'b0;
      abort_seen = 1'b0;
      irq = 1'b0;
      loads_counted = 0;
      stores_counted = 0;
      commits_counted = 0;
      for (i = 0; i < NumLines; i = i + 1) core_view[i] = home_mem[i];
      #1;
      control_check = 1'b1;
      check_quiet("right after rst_n fell");
      if ({ld_rsp_valid, ctrl_rsp_valid, abort_valid, req_valid, rsp_valid, dat_valid} !== 6'b0)
        fail("a valid output did not fall with rst_n");
      if ({fill_credit, ack_credit, snp_credit} !== 3'b0) fail("a credit output did not fall with rst_n");
      repeat (cycles) @(posedge clk);
      #3;
      rst_n = 1'b1;
      released = 1'b1;

      // edges 0 and 1 keep the block quiet, edge 2 raises the readies and link_ready_o
      @(posedge clk);
      @(negedge clk);
      check_quiet("after edge 0");
      @(posedge clk);
      @(negedge clk);
      check_quiet("after edge 1");
      in_reset = 1'b0;
      @(negedge clk);
      checks = checks + 1;
      if ({ld_req_ready, st_req_ready, ctrl_req_ready, pready, link_ready} !== 5'b11111)
        fail($sformatf("after edge 2 load %b store %b control %b apb %b link %b ready", ld_req_ready,
                       st_req_ready, ctrl_req_ready, pready, link_ready));
      abort_ready = 1'b1;
    end
  endtask

  `include "gls_state.svh"

  task automatic summary;
    integer n;
    begin
      $display("gls: checks %0d, REQ reads %0d, write-backs %0d, S grants %0d, errored fills %0d", checks,
               reads_seen, write_backs_seen, shared_grants, error_fills);
      $display("gls: macro accesses with unknown controls before the first release %0d, after it %0d",
               macro_faults_early, macro_faults);
      for (n = 0; n < NumOutputs; n = n + 1)
        if (x_cycles[n] != 0)
          if (n < NumControls)
            $display("gls: output %0s unknown in %0d cycle(s), first in cycle %0d", output_name[n], x_cycles[n],
                     x_first[n]);
          else
            $display("gls: output %0s unknown in %0d cycle(s) (%0d with its valid set), first in cycle %0d",
                     output_name[n], x_cycles[n], x_with_valid[n], x_first[n]);
      if (errors == 0 && payload_check) $display("gls: PASSED, %0s build", SigBuild ? "sig" : "base");
      else $display("gls: FAILED, %0s build, %0d error(s)", SigBuild ? "sig" : "base", errors);
      $finish;
    end
  endtask

  // sequence
  integer waited;
  integer count;
  reg [31:0] value;
  initial begin
    // power-on with every flop and macro word unknown
    repeat (3) @(posedge clk);
    scan_state("before_reset", 1'b1);
    step = "power-on reset";
    reset_block(4);
    scan_state("power_on_reset", 1'b0);

    step = "link-up";
    repeat (6) @(negedge clk);
    if (link_ready !== 1'b1 || !hn_link_ready) fail("link is not up");
    payload_check = 1'b1;
    repeat (10) @(negedge clk);
    scan_state("link_up", 1'b0);

    step = "registers";
    apb_expect(RegId, IdValue);
    apb_expect(RegBuild, BuildValue);
    apb_expect(RegStatus, 32'd0);

    step = "smoke";
    store(0, 0, 64'h0123_4567_89ab_cdef, 8'hff);
    load(6'd1, 0, 0);
    load(6'd2, 0, 1);
    load(6'd3, 1, 3);
    store(0, 1, 64'hffee_ddcc_bbaa_9988, 8'h3c);
    load(6'd4, 0, 1);
    load(6'd5, 1, 5);
    control_expect(CtrlFence, StatusOk, 3'd0);
    wait_idle();

    step = "transaction commit";
    control_expect(CtrlBegin, StatusOk, 3'd1);
    store(2, 2, 64'h5555_aaaa_1234_8765, 8'hff);
    load(6'd6, 2, 2);
    load(6'd7, 3, 0);
    control_expect(CtrlCommit, StatusOk, 3'd0);
    apb_expect(RegCommits, 32'd1);
    wait_idle();
    snoop(SnpShared, 1'b0, 2);
    checks = checks + 1;
    if (snoop_state !== MesiS || snoop_has_data !== 1'b1)
      fail($sformatf("SNP_SHARED of a committed M line answered state %0d data %b", snoop_state, snoop_has_data));
    else expect_equal("snoop data of the committed line", snoop_data, core_view[2]);
    wait_idle();

    step = "transaction abort";
    control_expect(CtrlBegin, StatusOk, 3'd1);
    load(6'd8, 4, 0);
    store(5, 1, 64'h0bad_cafe_0bad_cafe, 8'hff);
    control_expect(CtrlFence, StatusOk, 3'd1);
    wait_idle();
    snoop(SnpInval, 1'b1, 4);
    checks = checks + 1;
    if (snoop_state !== MesiI || snoop_has_data !== 1'b0)
      fail($sformatf("SNP_INVAL of a read-set E line answered state %0d data %b", snoop_state, snoop_has_data));
    repeat (6) @(negedge clk);
    checks = checks + 1;
    if (!abort_seen) fail("no abort report after a conflicting snoop");
    else if (abort_cause !== CauseConflict) fail($sformatf("abort cause %0d, expected conflict", abort_cause));
    else if (abort_cycle - snoop_sent_cycle > 5)
      fail($sformatf("abort report %0d cycles after the snoop", abort_cycle - snoop_sent_cycle));
    abort_seen = 1'b0;
    core_view[5] = home_mem[5];
    apb_expect(RegLastAbort, {29'd0, CauseConflict});
    apb_expect(RegLastAbortLine, line_of(4) & 32'hffff_ffff);
    apb_expect(RegAbortsConflict, 32'd1);
    apb_expect(RegStatus, 32'd0);
    load(6'd9, 5, 1);
    load(6'd10, 4, 0);
    control_expect(CtrlCommit, StatusError, 3'd0);
    wait_idle();

    step = "write-back";
    for (i = 0; i < 8; i = i + 1) store(SetLines + i, i, {8'(i), 56'h00c0_ffee_0000_00} | 64'(i * 3), 8'hff);
    control_expect(CtrlFence, StatusOk, 3'd0);
    wait_idle();
    check_write_back_data = 1'b1;
    write_back_beats = 0;
    count = write_backs_seen;
    load(6'd16, SetLines + 8, 6);
    wait_idle();
    checks = checks + 1;
    if (write_backs_seen != count + 1 || write_back_beats != 1)
      fail($sformatf("a miss into a set of eight dirty lines sent %0d write-back(s) and %0d data beat(s)",
                     write_backs_seen - count, write_back_beats));
    else if (last_write_back < SetLines || last_write_back >= SetLines + 8 || last_write_back_op !== ReqWrBack)
      fail($sformatf("write-back op %0d of line %0d, expected WR_BACK of a line of set %0d", last_write_back_op,
                     last_write_back, VictimSet));
    expect_equal("WB_ACK credits held by the home node after the write-back", ack_credits, 4);
    for (i = 0; i < 9; i = i + 1) load(6'(17 + i), SetLines + i, i < 8 ? i : 6);
    wait_idle();
    check_write_back_data = 1'b0;
    $display("gls: write-backs in the victim set %0d, data beats checked %0d", write_backs_seen - count,
             write_back_beats);

    step = "shared grant";
    grant_shared[11] = 1'b1;
    load(6'd26, 11, 0);
    wait_idle();
    checks = checks + 1;
    if (reads_of[11] != 1 || read_op[11] !== ReqRdShared || grant_of[11] !== MesiS)
      fail($sformatf("load miss sent %0d read(s), last op %0d granted %0d, expected one RD_SHARED granted S",
                     reads_of[11], read_op[11], grant_of[11]));
    store(11, 3, 64'h5a5a_0011_2233_a5a5, 8'hff);
    control_expect(CtrlFence, StatusOk, 3'd0);
    wait_idle();
    checks = checks + 1;
    if (reads_of[11] != 2 || read_op[11] !== ReqRdUnique || grant_of[11] !== MesiE)
      fail($sformatf("store to an S line sent %0d read(s) in all, last op %0d granted %0d, expected RD_UNIQUE",
                     reads_of[11], read_op[11], grant_of[11]));
    load(6'd27, 11, 3);
    load(6'd28, 11, 0);
    grant_shared[11] = 1'b0;
    snoop(SnpShared, 1'b0, 11);
    checks = checks + 1;
    if (snoop_state !== MesiS || snoop_has_data !== 1'b1)
      fail($sformatf("SNP_SHARED of an upgraded M line answered state %0d data %b", snoop_state, snoop_has_data));
    else expect_equal("snoop data of the upgraded line", snoop_data, core_view[11]);
    wait_idle();

    step = "fill error";
    error_next[12] = 1'b1;
    load_issue(6'd29, 12, 1);
    load_check_error(6'd29);
    error_next[13] = 1'b1;
    store(13, 2, 64'hdead_0000_beef_0000, 8'hff);
    control_expect(CtrlFence, StatusOk, 3'd0);
    wait_idle();
    checks = checks + 1;
    if (error_next[12] || error_next[13] || read_op[13] !== ReqRdUnique)
      fail("the errored fills were not both asked for, the store by RD_UNIQUE");
    // the dropped doubleword may read either value, so only the others are loaded
    core_view[13] = home_mem[13];
    apb_expect(RegFillError, 32'd1);
    apb_expect(RegFillErrors, error_fills_counted);
    apb_expect(RegStoreDrops, 32'd1);
    apb_write(RegFillError, 32'hffff_fffe);
    apb_expect(RegFillError, 32'd1);
    apb_write(RegFillError, 32'd1);
    apb_expect(RegFillError, 32'd0);
    load(6'd30, 12, 1);
    load(6'd31, 13, 0);
    load(6'd32, 13, 7);
    wait_idle();

    step = "interrupt";
    control_expect(CtrlBegin, StatusOk, 3'd1);
    load(6'd33, 14, 0);
    store(14, 2, 64'h1a2b_3c4d_5e6f_7081, 8'hff);
    control_expect(CtrlFence, StatusOk, 3'd1);
    apb_expect(RegStatus, 32'h0000_0011);
    abort_ready = 1'b0;
    @(negedge clk);
    irq = 1'b1;
    waited = 0;
    while (abort_valid !== 1'b1) wait_cycle("abort_valid_o after irq_i", waited);
    $display("gls: abort report %0d cycles after irq_i rose", waited);
    irq = 1'b0;
    expect_equal("abort cause of an interrupt", abort_status, CauseInterrupt);
    repeat (3) begin
      @(negedge clk);
      checks = checks + 1;
      if (abort_valid !== 1'b1 || abort_status !== CauseInterrupt)
        fail($sformatf("abort report not held while abort_ready_i is low (valid %b cause %0d)", abort_valid,
                       abort_status));
    end
    if (abort_seen) fail("abort report taken while abort_ready_i was low");
    @(posedge clk);
    #1 abort_ready = 1'b1;
    @(negedge clk);
    @(negedge clk);
    checks = checks + 1;
    if (!abort_seen || abort_cause !== CauseInterrupt) fail("the interrupt abort report was not taken");
    if (abort_valid !== 1'b0) fail("abort_valid_o still high after the report was taken");
    abort_seen = 1'b0;
    core_view[14] = home_mem[14];
    apb_expect(RegLastAbort, {29'd0, CauseInterrupt});
    apb_expect(RegLastAbortLine, 32'd0);
    apb_expect(RegAbortsInterrupt, 32'd1);
    apb_expect(RegStatus, 32'd0);
    control_expect(CtrlCommit, StatusError, 3'd0);
    load(6'd34, 14, 2);
    load(6'd35, 14, 0);
    wait_idle();

    step = "register writes";
    apb_expect(RegLoads, loads_counted);
    apb_expect(RegStores, stores_counted);
    apb_expect(RegCommits, commits_counted);
    apb_expect(RegFillErrors, error_fills_counted);
    apb_expect_error(1'b1, RegUnmapped, 32'hffff_ffff);
    apb_expect_error(1'b0, RegUnmapped, 32'd0);
    apb_expect_error(1'b1, 12'hffc, 32'hffff_ffff);
    apb_expect_error(1'b1, RegControl + 12'd2, 32'hffff_ffff);
    apb_expect_error(1'b1, RegId, 32'd0);
    apb_expect(RegId, IdValue);
    apb_expect(RegLoads, loads_counted);
    apb_write(RegControl, 32'hffff_ffff);
    count = apb_cycle;
    apb_expect(RegControl, 32'd0);
    apb_read(RegCycles, value);
    checks = checks + 1;
    if (value > apb_cycle - count + 2 || value + 4 < apb_cycle - count)
      fail($sformatf("CYCLES reads %0d %0d cycles after the counter clear", value, apb_cycle - count));
    loads_counted = 0;
    stores_counted = 0;
    commits_counted = 0;
    error_fills_counted = 0;
    apb_expect(RegLoads, 32'd0);
    apb_expect(RegStores, 32'd0);
    apb_expect(RegCommits, 32'd0);
    apb_expect(RegAbortsConflict, 32'd0);
    apb_expect(RegAbortsInterrupt, 32'd0);
    apb_expect(RegStoreDrops, 32'd0);
    apb_expect(RegFillErrors, 32'd0);
    apb_expect(RegLastAbort, {29'd0, CauseInterrupt});
    load(6'd36, 0, 0);
    apb_expect(RegLoads, loads_counted);

    step = "reset in traffic";
    store(6, 0, 64'h1111_2222_3333_4444, 8'hff);
    store(7, 4, 64'h6666_7777_8888_9999, 8'hff);
    load_issue(6'd11, 8, 2);
    load_issue(6'd12, 9, 7);
    store(0, 2, 64'h7777_0000_7777_0000, 8'hff);
    waited = 0;
    while (load_pending == 64'd0 || comp_ack_wait == 8'd0 || fill_count == 0)
      wait_cycle("a fill in flight with more to come", waited);
    $display("gls: at the reset, loads pending %0d, fills queued %0d, COMP_ACKs awaited %0d",
             $countones(load_pending), fill_count, $countones(comp_ack_wait));
    reset_block(3);
    scan_state("reset_in_traffic", 1'b0);
    repeat (6) @(negedge clk);
    if (link_ready !== 1'b1 || !hn_link_ready) fail("link is not up after the second reset");

    step = "after reset";
    apb_expect(RegCommits, 32'd0);
    apb_expect(RegLastAbort, 32'd0);
    load(6'd11, 6, 0);
    load(6'd12, 0, 0);
    load(6'd13, 2, 2);
    store(7, 4, 64'h0f0f_0f0f_f0f0_f0f0, 8'h0f);
    load(6'd14, 7, 4);
    load(6'd15, 8, 2);
    control_expect(CtrlFence, StatusOk, 3'd0);
    wait_idle();
    apb_expect(RegLoads, loads_counted);
    apb_expect(RegStores, stores_counted);
    apb_expect(RegFillError, 32'd0);

    summary();
  end

  initial begin
    #5000000;
    fail("simulation time limit");
    summary();
  end

endmodule
