module tb_peer
  import adl_pkg::*;
  import tb_pkg::*;
#(
  parameter int unsigned Agent = 1
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  output logic        req_valid_o,
  output peer_req_t   req_o,
  input  logic        grant_valid_i,
  input  peer_grant_t grant_i,

  input  logic        snp_valid_i,
  input  peer_snp_t   snp_i,
  output logic        rsp_valid_o,
  output peer_rsp_t   rsp_o
);

  typedef struct {
    bit         is_store;
    dw_t        dw;
    logic [7:0] be;
    bit         tx;
  } op_t;

  typedef struct {
    peer_snp_t       snoop;
    longint unsigned due;
  } snoop_wait_t;

  // knobs
  int unsigned op_permille = 0;
  int unsigned store_permille = 500;
  int unsigned evict_permille = 10;
  int unsigned capacity = 6;
  int unsigned snoop_delay_max = 4;
  int unsigned run_max = 1;
  int unsigned tx_permille = 0;
  line_t       pool[$];

  adl_mesi_e   state[line_t];
  line_data_t  data[line_t];
  op_t         directed[$];
  op_t         run[$];
  op_t         current;
  op_t         run_rest[$];
  bit          have_op = 1'b0;
  bit          waiting = 1'b0;
  snoop_wait_t snoop_queue[$];

  longint unsigned loads_done = 0;
  longint unsigned stores_done = 0;
  longint unsigned misses = 0;
  longint unsigned tx_runs = 0;

  initial begin
    req_valid_o = 1'b0;
    req_o = '0;
    rsp_valid_o = 1'b0;
    rsp_o = '0;
  end

  // program interface
  // tx marks the request of the access as transactional, which the home node passes on in req_tx
  function automatic void load(dw_t dw, logic [7:0] be = 8'hff, bit tx = 1'b0);
    directed.push_back('{is_store: 1'b0, dw: dw, be: be, tx: tx});
  endfunction

  function automatic void store(dw_t dw, logic [7:0] be = 8'hff, bit tx = 1'b0);
    directed.push_back('{is_store: 1'b1, dw: dw, be: be, tx: tx});
  endfunction

  function automatic bit idle();
    return directed.size() == 0 && run.size() == 0 && !have_op && !waiting && snoop_queue.size() == 0;
  endfunction

  function automatic void set_state(line_t line, adl_mesi_e value);
    if (value == MesiI) state.delete(line);
    else state[line] = value;
    tb_model_pkg::set_holder(line, Agent, value == MesiI ? HoldNone : (value == MesiS ? HoldShared : HoldOwned),
                             $sformatf("peer %0d took %s", Agent, value.name()));
  endfunction

  function automatic bit pop_dirty(output line_t line, output line_data_t line_data);
    foreach (state[l]) begin
      if (state[l] == MesiM) begin
        line = l;
        line_data = data[l];
        set_state(l, MesiI);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void reset_state();
    state.delete();
    data.delete();
    directed.delete();
    run.delete();
    run_rest.delete();
    snoop_queue.delete();
    have_op = 1'b0;
    waiting = 1'b0;
  endfunction

  function automatic adl_mesi_e state_of(line_t line);
    return state.exists(line) ? state[line] : MesiI;
  endfunction

  function automatic void check_copies();
    foreach (state[line]) tb_model_pkg::check_line(line, data[line], $sformatf("copy held by peer %0d", Agent));
  endfunction

  function automatic bit snoop_waiting(line_t line);
    foreach (snoop_queue[i]) if (snoop_queue[i].snoop.line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void perform(op_t op);
    line_t line;
    addr_t address;
    logic [7:0] value;
    line = line_of_dw(op.dw);
    if (op.is_store && state_of(line) != MesiE && state_of(line) != MesiM) begin
      fail($sformatf("peer %0d wrote without ownership", Agent));
    end
    for (int lane = 0; lane < DwBytes; lane++) begin
      if (!op.be[lane]) continue;
      address = dw_address(op.dw) + addr_t'(lane);
      if (op.is_store) begin
        value = tb_model_pkg::fresh_byte(address);
        data[line][8*address[5:0]+:8] = value;
        tb_model_pkg::peer_write(address, value);
      end else begin
        tb_model_pkg::peer_read(Agent, address, data[line][8*address[5:0]+:8]);
      end
    end
    if (op.is_store) begin
      if (state_of(line) != MesiM) set_state(line, MesiM);
      stores_done++;
    end else begin
      loads_done++;
    end
    progress++;
  endfunction

  function automatic op_t random_op();
    op_t op;
    line_t line;
    line = pool[urange(0, pool.size() - 1)];
    op.is_store = chance(store_permille);
    op.dw = {line, 3'(urange(0, 7))};
    op.be = chance(500) ? 8'hff : 8'(urange(1, 255));
    op.tx = 1'b0;
    return op;
  endfunction

  // A run is 1 to run_max doublewords of one line, all loads or all stores. A transactional
  // run is performed in one cycle once the line is held, so it commits and never aborts.
  function automatic void random_run();
    op_t op;
    int unsigned length;
    int unsigned first;
    op = random_op();
    length = urange(1, run_max);
    first = urange(0, 8 - length);
    op.tx = tx_permille != 0 && chance(tx_permille);
    if (op.tx) tx_runs++;
    for (int unsigned i = 0; i < length; i++) begin
      op.dw = {line_of_dw(op.dw), 3'(first + i)};
      if (i != 0) op.be = chance(500) ? 8'hff : 8'(urange(1, 255));
      run.push_back(op);
    end
  endfunction

  function automatic void perform_current();
    perform(current);
    foreach (run_rest[i]) perform(run_rest[i]);
    run_rest.delete();
  endfunction

  always @(posedge clk_i) begin
    line_t line;
    line_t victim;
    bit request_used;
    bit permitted;
    snoop_wait_t answer;
    adl_mesi_e held;
    peer_rsp_t response;
    if (!rst_ni) begin
      req_valid_o <= 1'b0;
      rsp_valid_o <= 1'b0;
    end else begin
      req_valid_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      request_used = 1'b0;

      if (grant_valid_i) begin
        line = line_of_dw(current.dw);
        if (!waiting || grant_i.line != line) fail($sformatf("peer %0d got a grant it did not ask for", Agent));
        if (current.is_store && grant_i.state != MesiE) fail($sformatf("peer %0d store granted S", Agent));
        data[line] = grant_i.data;
        set_state(line, grant_i.state);
        perform_current();
        waiting = 1'b0;
        have_op = 1'b0;
      end

      // snoops are answered in order after a random delay
      if (snp_valid_i) snoop_queue.push_back('{snoop: snp_i, due: cycle + 64'(urange(1, snoop_delay_max))});
      if (snoop_queue.size() != 0 && snoop_queue[0].due <= cycle) begin
        answer = snoop_queue.pop_front();
        line = answer.snoop.line;
        held = state_of(line);
        response.line = line;
        response.has_data = held == MesiM;
        response.data = data.exists(line) ? data[line] : '0;
        if (answer.snoop.op == SnpShared && held != MesiI) begin
          set_state(line, MesiS);
          response.state = MesiS;
        end else begin
          if (held != MesiI) set_state(line, MesiI);
          response.state = MesiI;
        end
        rsp_o <= response;
        rsp_valid_o <= 1'b1;
      end

      if (!waiting && !have_op) begin
        if (run.size() == 0 && directed.size() == 0 && pool.size() != 0 && op_permille != 0 && chance(op_permille)) begin
          if (run_max > 1 || tx_permille != 0) random_run();
          else run.push_back(random_op());
        end
        if (run.size() != 0) begin
          current = run.pop_front();
          have_op = 1'b1;
          while (current.tx && run.size() != 0) run_rest.push_back(run.pop_front());
        end else if (directed.size() != 0) begin
          current = directed.pop_front();
          have_op = 1'b1;
        end else if (state.size() != 0 && chance(evict_permille)) begin
          // spontaneous eviction
          void'(state.first(victim));
          for (int skip = int'(urange(0, state.size() - 1)); skip > 0; skip--) void'(state.next(victim));
          if (!snoop_waiting(victim)) begin
            if (state[victim] == MesiM) begin
              req_o <= '{op: PeerWrBack, tx: 1'b0, line: victim, data: data[victim]};
              req_valid_o <= 1'b1;
              request_used = 1'b1;
            end
            set_state(victim, MesiI);
          end
        end
      end

      if (!waiting && have_op && !request_used) begin
        line = line_of_dw(current.dw);
        permitted = current.is_store ? (state_of(line) == MesiE || state_of(line) == MesiM)
                                     : state_of(line) != MesiI;
        if (permitted) begin
          perform_current();
          have_op = 1'b0;
        end else if (!state.exists(line) && state.size() >= capacity) begin
          foreach (state[l]) begin
            if (!snoop_waiting(l)) begin
              if (state[l] == MesiM) begin
                req_o <= '{op: PeerWrBack, tx: 1'b0, line: l, data: data[l]};
                req_valid_o <= 1'b1;
              end
              set_state(l, MesiI);
              break;
            end
          end
        end else begin
          req_o <= '{op: current.is_store ? PeerRdUnique : PeerRdShared, tx: current.tx, line: line, data: '0};
          req_valid_o <= 1'b1;
          waiting = 1'b1;
          misses++;
        end
      end
    end
  end

endmodule
