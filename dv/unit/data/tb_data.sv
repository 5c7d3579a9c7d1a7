module tb_data;
  import adl_pkg::*;

  localparam int unsigned Rows = DataMacroWords;
  localparam int unsigned RandomCycles = 40000;

  typedef logic [DataMacroAddrWidth-1:0] row_addr_t;
  typedef logic [RowBits-1:0] row_data_t;
  typedef logic [WayWidth-1:0] way_t;

  typedef enum int {
    ClientNone,
    ClientSnoop,
    ClientFill,
    ClientLoad,
    ClientDrainWrite,
    ClientDrainRead
  } client_e;

  typedef struct {
    bit        snp;
    way_t      snp_way;
    row_addr_t snp_row;
    bit        fill;
    bit        fill_we;
    way_t      fill_way;
    row_addr_t fill_row;
    row_data_t fill_wdata;
    bit        ld;
    way_t      ld_way;
    row_addr_t ld_row;
    bit        dr_rd;
    way_t      dr_rd_way;
    row_addr_t dr_rd_row;
    bit        dr_wr;
    way_t      dr_wr_way;
    row_addr_t dr_wr_row;
    row_data_t dr_wdata;
    bit        urgent;
    bit        pressure;
    bit        ld_urgent;
  } stim_t;

  typedef struct {
    bit                 ld_gnt;
    bit                 dr_rd_gnt;
    bit                 dr_wr_gnt;
    bit                 fill_gnt;
    logic [NumWays-1:0] enables;
  } result_t;

  typedef struct {
    bit        valid;
    bit        known;
    row_data_t data;
  } expect_t;

  logic                    clk;
  logic                    rst_n;

  // dut
  logic                    ld_data_req;
  way_t                    ld_data_way;
  row_addr_t               ld_data_row;
  logic                    ld_data_gnt;
  row_data_t               ld_data_rdata;
  logic                    ld_data_urgent;
  logic                    dr_data_rd_req;
  way_t                    dr_data_rd_way;
  row_addr_t               dr_data_rd_row;
  logic                    dr_data_urgent;
  logic                    dr_data_pressure;
  logic                    dr_data_rd_gnt;
  row_data_t               dr_data_rdata;
  logic                    dr_data_wr_req;
  way_t                    dr_data_wr_way;
  row_addr_t               dr_data_wr_row;
  row_data_t               dr_data_wdata;
  logic                    dr_data_wr_gnt;
  logic                    fill_data_req;
  logic                    fill_data_we;
  way_t                    fill_data_way;
  row_addr_t               fill_data_row;
  row_data_t               fill_data_wdata;
  logic                    fill_data_gnt;
  row_data_t               fill_data_rdata;
  logic                    snp_data_req;
  way_t                    snp_data_way;
  row_addr_t               snp_data_row;
  row_data_t               snp_data_rdata;
  logic      [NumWays-1:0] data_enables;

  adl_data #(
      .Cfg(AdlBaseCfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ld_data_req_i     (ld_data_req),
      .ld_data_way_i     (ld_data_way),
      .ld_data_row_i     (ld_data_row),
      .ld_data_gnt_o     (ld_data_gnt),
      .ld_data_rdata_o   (ld_data_rdata),
      .ld_data_urgent_i  (ld_data_urgent),
      .dr_data_rd_req_i  (dr_data_rd_req),
      .dr_data_rd_way_i  (dr_data_rd_way),
      .dr_data_rd_row_i  (dr_data_rd_row),
      .dr_data_urgent_i  (dr_data_urgent),
      .dr_data_pressure_i(dr_data_pressure),
      .dr_data_rd_gnt_o  (dr_data_rd_gnt),
      .dr_data_rdata_o   (dr_data_rdata),
      .dr_data_wr_req_i  (dr_data_wr_req),
      .dr_data_wr_way_i  (dr_data_wr_way),
      .dr_data_wr_row_i  (dr_data_wr_row),
      .dr_data_wdata_i   (dr_data_wdata),
      .dr_data_wr_gnt_o  (dr_data_wr_gnt),
      .fill_data_req_i   (fill_data_req),
      .fill_data_we_i    (fill_data_we),
      .fill_data_way_i   (fill_data_way),
      .fill_data_row_i   (fill_data_row),
      .fill_data_wdata_i (fill_data_wdata),
      .fill_data_gnt_o   (fill_data_gnt),
      .fill_data_rdata_o (fill_data_rdata),
      .snp_data_req_i    (snp_data_req),
      .snp_data_way_i    (snp_data_way),
      .snp_data_row_i    (snp_data_row),
      .snp_data_rdata_o  (snp_data_rdata),
      .data_enables_o    (data_enables)
  );

  initial clk = 1'b0;
  always #5ns clk = ~clk;

  // reference array and row buffer key
  row_data_t   ref_mem                [NumWays][Rows];
  bit          ref_known              [NumWays][Rows];
  bit          rb_valid;
  way_t        rb_way;
  row_addr_t   rb_row;
  expect_t     exp_ld;
  expect_t     exp_dr;
  expect_t     exp_fill;
  expect_t     exp_snp;
  row_data_t   seen_ld_rdata;

  // statistics
  int unsigned cycles;
  int unsigned checks;
  int unsigned macro_enables;
  int unsigned ld_rb_hits;
  int unsigned dr_rb_hits;
  int unsigned ld_rb_hits_on_busy_way;
  int unsigned rb_hits_with_write;
  int unsigned ld_lost;
  int unsigned urgent_wins;
  int unsigned pressure_wins;
  int unsigned urgent_load_wins;
  int unsigned drain_write_over_read;
  int unsigned rb_fill_clears;

  function automatic row_data_t random_row_data();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic stim_t idle_stim();
    stim_t s;
    s = '{default: '0};
    return s;
  endfunction

  task automatic fail(input string message);
    $display("[%0t] ERROR: %s", $time, message);
    $fatal(1, "tb_data failed");
  endtask

  task automatic drive(input stim_t s);
    snp_data_req = s.snp;
    snp_data_way = s.snp_way;
    snp_data_row = s.snp_row;
    fill_data_req = s.fill;
    fill_data_we = s.fill_we;
    fill_data_way = s.fill_way;
    fill_data_row = s.fill_row;
    fill_data_wdata = s.fill_wdata;
    ld_data_req = s.ld;
    ld_data_way = s.ld_way;
    ld_data_row = s.ld_row;
    dr_data_rd_req = s.dr_rd;
    dr_data_rd_way = s.dr_rd_way;
    dr_data_rd_row = s.dr_rd_row;
    dr_data_wr_req = s.dr_wr;
    dr_data_wr_way = s.dr_wr_way;
    dr_data_wr_row = s.dr_wr_row;
    dr_data_wdata = s.dr_wdata;
    dr_data_urgent = s.urgent;
    dr_data_pressure = s.pressure;
    ld_data_urgent = s.ld_urgent;
  endtask

  // owner of each macro from a priority list per way, and the grants that follow
  task automatic predict(input stim_t s, output result_t r, output client_e owner[NumWays],
                         output bit ld_rb, output bit dr_rb);
    ld_rb = s.ld && rb_valid && rb_way == s.ld_way && rb_row == s.ld_row;
    dr_rb = s.dr_rd && rb_valid && rb_way == s.dr_rd_way && rb_row == s.dr_rd_row;
    r.enables = '0;
    for (int way = 0; way < NumWays; way++) begin
      client_e order       [$];
      bit      ld_macro;
      bit      dr_wr_macro;
      bit      dr_rd_macro;
      ld_macro = s.ld && !ld_rb && s.ld_way == way_t'(way);
      dr_wr_macro = s.dr_wr && s.dr_wr_way == way_t'(way);
      dr_rd_macro = s.dr_rd && !dr_rb && s.dr_rd_way == way_t'(way);
      if (s.snp && s.snp_way == way_t'(way)) order.push_back(ClientSnoop);
      if (s.fill && s.fill_way == way_t'(way)) order.push_back(ClientFill);
      // occupancy puts the drain first only until the load has lost twice
      if (s.urgent || (s.pressure && !s.ld_urgent)) begin
        if (dr_wr_macro) order.push_back(ClientDrainWrite);
        if (dr_rd_macro) order.push_back(ClientDrainRead);
        if (ld_macro) order.push_back(ClientLoad);
      end else begin
        if (ld_macro) order.push_back(ClientLoad);
        if (dr_wr_macro) order.push_back(ClientDrainWrite);
        if (dr_rd_macro) order.push_back(ClientDrainRead);
      end
      owner[way] = order.size() > 0 ? order[0] : ClientNone;
      r.enables[way] = order.size() > 0;
    end
    r.ld_gnt = s.ld && (ld_rb || owner[s.ld_way] == ClientLoad);
    r.dr_rd_gnt = s.dr_rd && (dr_rb || owner[s.dr_rd_way] == ClientDrainRead);
    r.dr_wr_gnt = s.dr_wr && owner[s.dr_wr_way] == ClientDrainWrite;
    r.fill_gnt = s.fill && owner[s.fill_way] == ClientFill;
  endtask

  task automatic check_return(input string name, input expect_t e, input row_data_t actual);
    if (e.valid && e.known) begin
      checks++;
      if (actual !== e.data) begin
        fail($sformatf("%s read data %h, expected %h", name, actual, e.data));
      end
    end
  endtask

  function automatic expect_t expect_of(input bit valid, input way_t way, input row_addr_t row);
    expect_t e;
    e.valid = valid;
    e.known = ref_known[way][row];
    e.data  = ref_mem[way][row];
    return e;
  endfunction

  // one cycle: drive, compare grants and returns, update the reference
  task automatic step(input stim_t s, output result_t actual);
    result_t expected;
    client_e owner    [NumWays];
    bit      ld_rb;
    bit      dr_rb;

    drive(s);
    #1ns;
    predict(s, expected, owner, ld_rb, dr_rb);
    check_return("load", exp_ld, ld_data_rdata);
    check_return("drain", exp_dr, dr_data_rdata);
    check_return("fill", exp_fill, fill_data_rdata);
    check_return("snoop", exp_snp, snp_data_rdata);
    seen_ld_rdata = ld_data_rdata;

    actual.ld_gnt = ld_data_gnt;
    actual.dr_rd_gnt = dr_data_rd_gnt;
    actual.dr_wr_gnt = dr_data_wr_gnt;
    actual.fill_gnt = fill_data_gnt;
    actual.enables = data_enables;
    if (s.ld && actual.ld_gnt !== expected.ld_gnt) fail("load grant");
    if (s.dr_rd && actual.dr_rd_gnt !== expected.dr_rd_gnt) fail("drain read grant");
    if (s.dr_wr && actual.dr_wr_gnt !== expected.dr_wr_gnt) fail("drain write grant");
    if (s.fill && actual.fill_gnt !== expected.fill_gnt) fail("fill grant");
    if (actual.enables !== expected.enables) begin
      fail($sformatf("enables %b, expected %b", actual.enables, expected.enables));
    end
    checks++;

    // statistics
    cycles++;
    macro_enables += $countones(expected.enables);
    if (ld_rb) ld_rb_hits++;
    if (dr_rb) dr_rb_hits++;
    if (ld_rb && owner[s.ld_way] != ClientNone) ld_rb_hits_on_busy_way++;
    if ((ld_rb || dr_rb) && s.dr_wr && expected.dr_wr_gnt && s.dr_wr_way == rb_way &&
        s.dr_wr_row == rb_row) begin
      rb_hits_with_write++;
    end
    if (s.ld && !expected.ld_gnt) ld_lost++;
    if (s.urgent && s.ld && owner[s.ld_way] inside {ClientDrainWrite, ClientDrainRead}) begin
      urgent_wins++;
    end
    if (!s.urgent && s.pressure && s.ld && owner[s.ld_way] inside {ClientDrainWrite, ClientDrainRead})
    begin
      pressure_wins++;
    end
    if (!s.urgent && s.pressure && s.ld_urgent && owner[s.ld_way] == ClientLoad &&
        ((s.dr_wr && s.dr_wr_way == s.ld_way) || (s.dr_rd && !dr_rb && s.dr_rd_way == s.ld_way)))
    begin
      urgent_load_wins++;
    end
    if (s.dr_wr && s.dr_rd && !dr_rb && s.dr_wr_way == s.dr_rd_way &&
        owner[s.dr_wr_way] == ClientDrainWrite) begin
      drain_write_over_read++;
    end

    // returns of the next cycle see the array before this cycle's writes
    exp_ld   = expect_of(expected.ld_gnt, s.ld_way, s.ld_row);
    exp_dr   = expect_of(expected.dr_rd_gnt, s.dr_rd_way, s.dr_rd_row);
    exp_fill = expect_of(expected.fill_gnt && !s.fill_we, s.fill_way, s.fill_row);
    exp_snp  = expect_of(s.snp, s.snp_way, s.snp_row);

    for (int way = 0; way < NumWays; way++) begin
      if (owner[way] == ClientFill && s.fill_we) begin
        ref_mem[way][s.fill_row]   = s.fill_wdata;
        ref_known[way][s.fill_row] = 1'b1;
      end else if (owner[way] == ClientDrainWrite) begin
        ref_mem[way][s.dr_wr_row]   = s.dr_wdata;
        ref_known[way][s.dr_wr_row] = 1'b1;
      end
    end

    // the row buffer holds the last load or drain row read from a macro
    if (s.ld && owner[s.ld_way] == ClientLoad) begin
      rb_valid = 1'b1;
      rb_way   = s.ld_way;
      rb_row   = s.ld_row;
    end else if (s.dr_rd && owner[s.dr_rd_way] == ClientDrainRead) begin
      rb_valid = 1'b1;
      rb_way   = s.dr_rd_way;
      rb_row   = s.dr_rd_row;
    end else if (rb_valid && s.fill && s.fill_we && owner[s.fill_way] == ClientFill &&
                 s.fill_way == rb_way &&
                 s.fill_row[DataMacroAddrWidth-1:RowSelWidth] ==
                 rb_row[DataMacroAddrWidth-1:RowSelWidth]) begin
      rb_valid = 1'b0;
      rb_fill_clears++;
    end

    @(posedge clk);
    #1ns;
  endtask

  task automatic step_quiet(input stim_t s);
    result_t unused;
    step(s, unused);
  endtask

  task automatic reset_dut(input int unsigned length);
    drive(idle_stim());
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    rb_valid = 1'b0;
    exp_ld.valid = 1'b0;
    exp_dr.valid = 1'b0;
    exp_fill.valid = 1'b0;
    exp_snp.valid = 1'b0;
    @(posedge clk);
    #1ns;
  endtask

  // directed cases
  function automatic stim_t fill_write(input way_t way, input row_addr_t row,
                                       input row_data_t data);
    stim_t s;
    s = idle_stim();
    s.fill = 1'b1;
    s.fill_we = 1'b1;
    s.fill_way = way;
    s.fill_row = row;
    s.fill_wdata = data;
    return s;
  endfunction

  function automatic stim_t load_read(input way_t way, input row_addr_t row);
    stim_t s;
    s = idle_stim();
    s.ld = 1'b1;
    s.ld_way = way;
    s.ld_row = row;
    return s;
  endfunction

  task automatic expect_bit(input string name, input logic actual, input logic expected);
    if (actual !== expected) fail($sformatf("%s is %b, expected %b", name, actual, expected));
  endtask

  task automatic directed();
    stim_t     s;
    result_t   r;
    row_data_t old_data;
    row_data_t new_data;

    // fill a few rows of way 2 and way 5
    for (int row = 0; row < 8; row++) begin
      step_quiet(fill_write(2, row_addr_t'(row), random_row_data()));
      step_quiet(fill_write(5, row_addr_t'(row), random_row_data()));
    end

    // every client on way 2: only the snoop reads
    s = load_read(2, 1);
    s.snp = 1'b1;
    s.snp_way = 2;
    s.snp_row = 0;
    s.fill = 1'b1;
    s.fill_we = 1'b0;
    s.fill_way = 2;
    s.fill_row = 3;
    s.dr_wr = 1'b1;
    s.dr_wr_way = 2;
    s.dr_wr_row = 4;
    s.dr_wdata = random_row_data();
    s.dr_rd = 1'b1;
    s.dr_rd_way = 2;
    s.dr_rd_row = 5;
    step(s, r);
    expect_bit("fill grant under snoop", r.fill_gnt, 1'b0);
    expect_bit("load grant under snoop", r.ld_gnt, 1'b0);
    expect_bit("drain write grant under snoop", r.dr_wr_gnt, 1'b0);
    if (r.enables !== 8'b0000_0100) fail("one enable for the snoop");

    // fill ahead of the load
    s.snp   = 1'b0;
    s.dr_wr = 1'b0;
    s.dr_rd = 1'b0;
    step(s, r);
    expect_bit("fill grant over load", r.fill_gnt, 1'b1);
    expect_bit("load grant under fill", r.ld_gnt, 1'b0);

    // load ahead of the drain, urgent drain ahead of the load
    s = load_read(2, 1);
    s.dr_wr = 1'b1;
    s.dr_wr_way = 2;
    s.dr_wr_row = 6;
    s.dr_wdata = random_row_data();
    step(s, r);
    expect_bit("load grant over drain", r.ld_gnt, 1'b1);
    expect_bit("drain write grant under load", r.dr_wr_gnt, 1'b0);
    s.ld_row = 2;
    s.urgent = 1'b1;
    step(s, r);
    expect_bit("load grant under urgent drain", r.ld_gnt, 1'b0);
    expect_bit("urgent drain write grant", r.dr_wr_gnt, 1'b1);

    // occupancy alone wins over a load until the load is urgent
    s.urgent   = 1'b0;
    s.pressure = 1'b1;
    s.ld_row   = 3;
    step(s, r);
    expect_bit("load grant under pressure", r.ld_gnt, 1'b0);
    expect_bit("drain write grant under pressure", r.dr_wr_gnt, 1'b1);
    s.ld_urgent = 1'b1;
    s.ld_row = 5;
    step(s, r);
    expect_bit("urgent load grant over pressure", r.ld_gnt, 1'b1);
    expect_bit("drain write grant under an urgent load", r.dr_wr_gnt, 1'b0);
    s.urgent = 1'b1;
    s.ld_row = 6;
    step(s, r);
    expect_bit("urgent load grant under an urgent drain", r.ld_gnt, 1'b0);
    expect_bit("urgent drain write grant over an urgent load", r.dr_wr_gnt, 1'b1);

    // drain write ahead of drain read on one way, both on two ways
    s = idle_stim();
    s.dr_wr = 1'b1;
    s.dr_wr_way = 5;
    s.dr_wr_row = 0;
    s.dr_wdata = random_row_data();
    s.dr_rd = 1'b1;
    s.dr_rd_way = 5;
    s.dr_rd_row = 7;
    step(s, r);
    expect_bit("drain write over drain read", r.dr_wr_gnt, 1'b1);
    expect_bit("drain read under drain write", r.dr_rd_gnt, 1'b0);
    s.dr_rd_way = 2;
    s.dr_wdata  = random_row_data();
    step(s, r);
    expect_bit("drain write on way 5", r.dr_wr_gnt, 1'b1);
    expect_bit("drain read on way 2", r.dr_rd_gnt, 1'b1);

    // read after write
    new_data = random_row_data();
    s = idle_stim();
    s.dr_wr = 1'b1;
    s.dr_wr_way = 5;
    s.dr_wr_row = 3;
    s.dr_wdata = new_data;
    step_quiet(s);
    step(load_read(5, 3), r);
    expect_bit("load after write", r.ld_gnt, 1'b1);
    step_quiet(idle_stim());
    if (seen_ld_rdata !== new_data) fail("read after write returns the old row");

    // row buffer: second read of the row needs no enable, also right after the capture
    step(load_read(5, 4), r);
    if (r.enables !== 8'b0010_0000) fail("first read enables way 5");
    step(load_read(5, 4), r);
    expect_bit("row buffer hit in the capture cycle", r.ld_gnt, 1'b1);
    if (r.enables !== '0) fail("row buffer hit enables a macro");
    step(load_read(5, 4), r);
    if (r.enables !== '0) fail("row buffer hit enables a macro");

    // row buffer hit while the way serves a snoop
    s = load_read(5, 4);
    s.snp = 1'b1;
    s.snp_way = 5;
    s.snp_row = 1;
    step(s, r);
    expect_bit("row buffer hit beside a snoop", r.ld_gnt, 1'b1);

    // same-cycle write returns the old row and updates the buffer
    old_data = ref_mem[5][4];
    new_data = random_row_data();
    s = load_read(5, 4);
    s.dr_wr = 1'b1;
    s.dr_wr_way = 5;
    s.dr_wr_row = 4;
    s.dr_wdata = new_data;
    step(s, r);
    expect_bit("row buffer hit beside its write", r.ld_gnt, 1'b1);
    expect_bit("write of the buffered row", r.dr_wr_gnt, 1'b1);
    step(load_read(5, 4), r);
    if (seen_ld_rdata !== old_data) fail("row buffer read returns the row after its write");
    if (r.enables !== '0) fail("row buffer hit after its write enables a macro");
    step_quiet(idle_stim());
    if (seen_ld_rdata !== new_data) fail("row buffer misses its write");

    // a fill write to another row of the line clears the buffer
    step_quiet(fill_write(5, 6, random_row_data()));
    step(load_read(5, 4), r);
    if (r.enables !== 8'b0010_0000) fail("row buffer survives a fill of its line");

    // a drain read of the buffered row needs no enable
    s = idle_stim();
    s.dr_rd = 1'b1;
    s.dr_rd_way = 5;
    s.dr_rd_row = 4;
    step(s, r);
    expect_bit("drain read from the row buffer", r.dr_rd_gnt, 1'b1);
    if (r.enables !== '0) fail("drain row buffer hit enables a macro");
    step_quiet(idle_stim());
  endtask

  // A load stream and a store stream share way 3 while six or more entries are
  // occupied. The drain side follows the drain pipe: the D1 read is asked only
  // when D2 is empty or written in the same cycle, and a stage is urgent after
  // two lost cycles. Every load must be granted by its third request.
  task automatic load_under_pressure(input int unsigned cycles);
    localparam way_t Way = 3;
    bit          ld_valid;
    int unsigned ld_lost;
    row_addr_t   ld_row;
    bit          d1_valid;
    int unsigned d1_lost;
    row_addr_t   d1_row;
    bit          d2_valid;
    int unsigned d2_lost;
    row_addr_t   d2_row;
    int unsigned next_ld_row;
    int unsigned next_dr_row;
    int unsigned loads;
    int unsigned writes;
    int unsigned worst;
    int unsigned lost_to_drain;

    ld_valid = 1'b1;
    ld_lost = 0;
    ld_row = row_addr_t'(128);
    next_ld_row = 129;
    d1_valid = 1'b1;
    d1_lost = 0;
    d1_row = row_addr_t'(0);
    d2_valid = 1'b1;
    d2_lost = 0;
    d2_row = row_addr_t'(100);
    next_dr_row = 1;
    loads = 0;
    writes = 0;
    worst = 0;
    lost_to_drain = 0;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      bit ld_gnt_seen;
      bit wr_gnt_seen;
      bit rd_req;
      bit rd_gnt_seen;

      drive(idle_stim());
      dr_data_pressure = 1'b1;
      dr_data_urgent = (d1_valid && d1_lost >= 2) || (d2_valid && d2_lost >= 2);
      ld_data_urgent = ld_valid && ld_lost >= 2;
      ld_data_req = ld_valid;
      ld_data_way = Way;
      ld_data_row = ld_row;
      dr_data_wr_req = d2_valid;
      dr_data_wr_way = Way;
      dr_data_wr_row = d2_row;
      dr_data_wdata = random_row_data();
      #1ns;
      wr_gnt_seen = d2_valid && dr_data_wr_gnt;
      rd_req = d1_valid && (!d2_valid || wr_gnt_seen);
      dr_data_rd_req = rd_req;
      dr_data_rd_way = Way;
      dr_data_rd_row = d1_row;
      #1ns;
      ld_gnt_seen = ld_valid && ld_data_gnt;
      rd_gnt_seen = rd_req && dr_data_rd_gnt;
      if (ld_valid && !ld_gnt_seen && (wr_gnt_seen || rd_gnt_seen)) lost_to_drain++;
      @(posedge clk);
      #1ns;

      if (ld_valid) begin
        if (ld_gnt_seen) begin
          loads++;
          if (ld_lost + 1 > worst) worst = ld_lost + 1;
          ld_lost = 0;
          ld_row = row_addr_t'(next_ld_row);
          next_ld_row = next_ld_row == 255 ? 129 : next_ld_row + 1;
        end else begin
          ld_lost++;
          if (ld_lost > 2) begin
            fail($sformatf(
                 "load of row %0d refused %0d times in a row under pressure", ld_row, ld_lost));
          end
        end
      end

      if (wr_gnt_seen) begin
        writes++;
        d2_valid = 1'b0;
      end else if (d2_valid) begin
        d2_lost++;
      end
      if (rd_gnt_seen) begin
        d2_valid = 1'b1;
        d2_lost = 0;
        d2_row = d1_row;
        d1_row = row_addr_t'(next_dr_row);
        d1_lost = 0;
        next_dr_row = next_dr_row == 127 ? 0 : next_dr_row + 1;
      end else if (rd_req) begin
        d1_lost++;
      end
    end

    $display("tb_data: load under pressure, %0d loads and %0d drain writes in %0d cycles", loads,
             writes, cycles);
    $display("tb_data: at most %0d requests per load, %0d refusals by a drain", worst,
             lost_to_drain);
    if (loads < cycles / 4 || writes < cycles / 4) fail("load or drain stream did not progress");
    if (lost_to_drain == 0 || worst < 3) fail("the drains never made a load wait for urgency");
  endtask

  // random traffic, dense (few rows and ways) or sparse
  function automatic way_t pick_way(input bit dense);
    return dense ? way_t'($urandom_range(3)) : way_t'($urandom_range(NumWays - 1));
  endfunction

  function automatic row_addr_t pick_row(input bit dense);
    return dense ? row_addr_t'($urandom_range(7)) : row_addr_t'($urandom_range(Rows - 1));
  endfunction

  function automatic stim_t random_stim(input bit dense);
    stim_t s;
    s = idle_stim();
    s.snp = $urandom_range(99) < 15;
    s.snp_way = pick_way(dense);
    s.snp_row = pick_row(dense);
    s.fill = $urandom_range(99) < 25;
    s.fill_we = $urandom_range(99) < 60;
    s.fill_way = pick_way(dense);
    s.fill_row = pick_row(dense);
    s.fill_wdata = random_row_data();
    s.ld = $urandom_range(99) < 60;
    s.ld_way = pick_way(dense);
    s.ld_row = pick_row(dense);
    if (rb_valid && $urandom_range(99) < 35) begin
      s.ld_way = rb_way;
      s.ld_row = rb_row;
    end
    s.dr_rd = $urandom_range(99) < 30;
    s.dr_rd_way = pick_way(dense);
    s.dr_rd_row = pick_row(dense);
    if (rb_valid && $urandom_range(99) < 25) begin
      s.dr_rd_way = rb_way;
      s.dr_rd_row = rb_row;
    end
    s.dr_wr = $urandom_range(99) < 30;
    s.dr_wr_way = pick_way(dense);
    s.dr_wr_row = pick_row(dense);
    if (rb_valid && $urandom_range(99) < 25) begin
      s.dr_wr_way = rb_way;
      s.dr_wr_row = rb_row;
    end
    s.dr_wdata = random_row_data();
    s.urgent = $urandom_range(99) < 20;
    s.pressure = $urandom_range(99) < 25;
    s.ld_urgent = $urandom_range(99) < 25;
    return s;
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    drive(idle_stim());
    // the reset falls after time zero, so its edge reaches every flop with an
    // asynchronous reset, including those on a stopped gated clock
    rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    rb_valid = 1'b0;
    exp_ld = '{default: '0};
    exp_dr = '{default: '0};
    exp_fill = '{default: '0};
    exp_snp = '{default: '0};
    repeat (3) @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    @(posedge clk);
    #1ns;

    directed();
    load_under_pressure(2000);
    reset_dut(2);

    for (int unsigned cycle = 0; cycle < RandomCycles; cycle++) begin
      if (cycle == RandomCycles / 2) begin
        // reset in mid-traffic, then an access in the first cycle after it
        reset_dut(2);
        step_quiet(load_read(way_t'(rb_way), rb_row));
      end
      step_quiet(random_stim(cycle % 4000 < 3000));
    end

    $display("tb_data: %0d cycles, %0d checks, %0d macro enables", cycles, checks, macro_enables);
    $display("tb_data: row buffer hits load %0d drain %0d, load hits on a busy way %0d",
             ld_rb_hits, dr_rb_hits, ld_rb_hits_on_busy_way);
    $display("tb_data: hits beside a write %0d, fill clears %0d, loads refused %0d",
             rb_hits_with_write, rb_fill_clears, ld_lost);
    $display("tb_data: urgent drain over load %0d, drain write over read %0d", urgent_wins,
             drain_write_over_read);
    $display("tb_data: pressure drain over load %0d, urgent load over pressure drain %0d",
             pressure_wins, urgent_load_wins);
    if (ld_rb_hits == 0 || dr_rb_hits == 0 || ld_rb_hits_on_busy_way == 0 ||
        rb_hits_with_write == 0 || rb_fill_clears == 0 || urgent_wins == 0 ||
        drain_write_over_read == 0 || pressure_wins == 0 || urgent_load_wins == 0) begin
      fail("a scenario was never reached");
    end
    $display("TEST PASSED: tb_data");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_data: watchdog");
  end

endmodule
