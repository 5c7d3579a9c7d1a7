module tb_sig;
  import adl_pkg::*;
  import adl_sig_h3_pkg::*;

  localparam adl_cfg_t Cfg = AdlSigCfg;
  localparam int unsigned Banks = 4;
  localparam int unsigned BankBits = 512;
  localparam int unsigned IndexW = 9;
  localparam int unsigned RandomCycles = 30000;

  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [IndexW-1:0] index_t;

  typedef struct {
    line_t  line;
    index_t index[Banks];
  } vector_t;

  // bank indexes of a few lines, evaluated from the generator's matrices outside the RTL
  vector_t golden[10] = '{
      '{38'h0000000001, '{9'h001, 9'h08b, 9'h0b3, 9'h163}},
      '{38'h2000000001, '{9'h080, 9'h094, 9'h167, 9'h02a}},
      '{38'h3fffffffff, '{9'h0bc, 9'h17a, 9'h092, 9'h158}},
      '{38'h123456789a, '{9'h1f8, 9'h07e, 9'h05b, 9'h0cb}},
      '{38'h0abcdef012, '{9'h06d, 9'h0f0, 9'h020, 9'h0a9}},
      '{38'h3c52e6b438, '{9'h166, 9'h00c, 9'h16e, 9'h051}},
      '{38'h19269e0d37, '{9'h1f0, 9'h1bb, 9'h091, 9'h187}},
      '{38'h03a6a3a450, '{9'h170, 9'h014, 9'h08c, 9'h1b2}},
      '{38'h34128b2f33, '{9'h18e, 9'h117, 9'h0ec, 9'h06d}},
      '{38'h06892f902b, '{9'h054, 9'h10a, 9'h139, 9'h068}}
  };

  logic clk;
  logic clk_rw;
  logic rst_n;
  logic gate_en;
  logic insert_valid;
  line_t insert_line;
  logic probe_valid;
  line_t probe_line;
  logic probe_hit;
  logic clear;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  adl_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (clk_rw)
  );

  adl_sig #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_rw),
      .rst_ni        (rst_n),
      .insert_valid_i(insert_valid),
      .insert_line_i (insert_line),
      .probe_valid_i (probe_valid),
      .probe_line_i  (probe_line),
      .probe_hit_o   (probe_hit),
      .clear_i       (clear)
  );

  // the snoop unit in the sig build, run beside the signature checks
  tb_snoop #(
      .SigBuild  (1'b1),
      .Standalone(1'b0)
  ) u_snoop_sig ();

  // model: one bit array per bank, indexed by a column-wise evaluation of the hash
  bit    m_bits              [Banks][BankBits];
  line_t m_column            [Banks][  IndexW];
  int    errors = 0;
  int    probes_hit = 0;
  int    probes_three = 0;
  int    dropped_inserts = 0;
  int    cycles = 0;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR: [%0t] %s", $time, message);
    if (errors > 20) $fatal(1, "TEST FAILED: tb_sig, too many errors");
  endfunction

  function automatic index_t model_index(input int bank, input line_t line);
    index_t index;
    for (int bit_index = 0; bit_index < IndexW; bit_index++) begin
      index[bit_index] = ^(line & m_column[bank][bit_index]);
    end
    return index;
  endfunction

  function automatic int model_count(input line_t line);
    int count = 0;
    for (int bank = 0; bank < Banks; bank++) count += int'(m_bits[bank][model_index(bank, line)]);
    return count;
  endfunction

  function automatic void model_clear();
    for (int bank = 0; bank < Banks; bank++) begin
      for (int position = 0; position < BankBits; position++) m_bits[bank][position] = 1'b0;
    end
  endfunction

  // one cycle: drive, apply at the edge, then check the registered probe
  // against the bits after the edge; a stopped clock holds the last answer
  bit last_hit = 1'b0;

  task automatic step(input bit gate, input bit insert, input line_t line, input line_t probe,
                      input bit do_clear, input bit valid = 1'b1);
    int  count;
    bit  expected;
    @(negedge clk);
    gate_en = gate;
    insert_valid = insert;
    insert_line = line;
    probe_valid = valid;
    probe_line = probe;
    clear = do_clear;
    cycles++;
    @(posedge clk);
    if (gate) begin
      if (do_clear) begin
        model_clear();
        if (insert) dropped_inserts++;
      end else if (insert) begin
        for (int bank = 0; bank < Banks; bank++) m_bits[bank][model_index(bank, line)] = 1'b1;
      end
    end
    #1;
    count = model_count(probe);
    expected = gate ? (valid && count == Banks) : last_hit;
    if (probe_hit !== expected) begin
      fail($sformatf("probe of %h (valid %b, clock %b): hit %b with %0d of %0d bank bits set",
                     probe, valid, gate, probe_hit, count, Banks));
    end
    last_hit = expected;
    if (gate && valid && count == Banks) probes_hit++;
    if (gate && valid && count == Banks - 1) probes_three++;
  endtask

  function automatic line_t random_line();
    return {6'($urandom), 32'($urandom)};
  endfunction

  initial begin
    automatic int unsigned seed = 1;
    line_t lines[$];
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // columns of the generated matrices, and the model checked on the golden indexes
    for (int bank = 0; bank < Banks; bank++) begin
      for (int bit_index = 0; bit_index < IndexW; bit_index++) begin
        for (int key = 0; key < LineAddrWidth; key++) begin
          m_column[bank][bit_index][key] = SigH3Matrix[bank][key][bit_index];
        end
      end
    end
    foreach (golden[vector]) begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (model_index(bank, golden[vector].line) !== golden[vector].index[bank]) begin
          fail($sformatf(
               "hash %0d of %h is %h, expected %h",
               bank,
               golden[vector].line,
               model_index(
                   bank, golden[vector].line
               ),
               golden[vector].index[bank]
               ));
        end
      end
    end
    model_clear();

    gate_en = 1'b1;
    insert_valid = 1'b0;
    insert_line = '0;
    probe_valid = 1'b0;
    probe_line = '0;
    clear = 1'b0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // empty after reset
    for (int index = 0; index < 20; index++) step(1'b1, 1'b0, '0, random_line(), 1'b0);

    // every inserted line hits, also when probed in the insert cycle
    for (int index = 0; index < 40; index++) begin
      automatic line_t line = random_line();
      lines.push_back(line);
      step(1'b1, 1'b1, line, line, 1'b0);
      if (!probe_hit) fail($sformatf("line %h probed in its insert cycle misses", line));
      step(1'b1, 1'b0, '0, line, 1'b0);
      if (!probe_hit) fail($sformatf("inserted line %h misses", line));
    end
    foreach (lines[index]) begin
      step(1'b1, 1'b0, '0, lines[index], 1'b0);
      if (!probe_hit) fail($sformatf("inserted line %h misses later", lines[index]));
    end

    // a clear empties every bank at one edge, and an insert in that cycle is dropped
    step(1'b1, 1'b1, lines[0], lines[1], 1'b1);
    foreach (lines[index]) begin
      step(1'b1, 1'b0, '0, lines[index], 1'b0);
      if (probe_hit) fail($sformatf("line %h hits after the clear", lines[index]));
    end

    // with the gated clock stopped an insert changes nothing
    step(1'b0, 1'b1, lines[2], lines[2], 1'b0);
    step(1'b1, 1'b0, '0, lines[2], 1'b0);
    if (probe_hit) fail("insert taken with the gated clock stopped");

    // random inserts, clears and probes, probes often near inserted lines
    for (int cycle = 0; cycle < RandomCycles; cycle++) begin
      automatic line_t line = random_line();
      automatic int pick = $urandom_range(99);
      line_t probe;
      if (lines.size() > 0 && pick < 40) begin
        probe = lines[$urandom_range(lines.size()-1)];
        if (pick < 20) probe[$urandom_range(LineAddrWidth-1)] ^= 1'b1;
      end else begin
        probe = random_line();
      end
      if ($urandom_range(999) < 3) begin
        step(1'b1, $urandom_range(1) == 1, line, probe, 1'b1);
        lines.delete();
      end else begin
        automatic bit insert = $urandom_range(99) < 30;
        step($urandom_range(99) < 95, insert, line, probe, 1'b0, $urandom_range(9) != 0);
        if (insert && gate_en) lines.push_back(line);
      end
    end

    $display(
        "tb_sig: %0d cycles, %0d probe hits, %0d probes with three of four bits, %0d dropped inserts",
        cycles, probes_hit, probes_three, dropped_inserts);
    if (probes_hit < 100 || probes_three < 20 || dropped_inserts < 5) begin
      fail("a listed case was not reached");
    end

    wait (u_snoop_sig.done);
    if (errors != 0) $fatal(1, "TEST FAILED: tb_sig, %0d errors", errors);
    $display("TEST PASSED: tb_sig");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "TEST FAILED: tb_sig, watchdog");
  end

endmodule
