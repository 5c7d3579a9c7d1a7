module tb_home
  import adl_pkg::*;
  import tb_pkg::*;
#(
  parameter int unsigned FillDepth = 2,
  parameter int unsigned AckDepth = 4,
  parameter int unsigned SnoopDepth = 4,
  parameter int unsigned MshrCount = 8,
  parameter int unsigned WriteBackCount = 4
) (
  input  logic          clk_i,
  input  logic          rst_ni,

  input  logic          link_ready_i,
  output logic          hn_link_ready_o,

  input  logic          req_valid_i,
  input  adl_fab_req_t  req_i,
  output logic          req_credit_o,

  output logic          fill_valid_o,
  output adl_fab_fill_t fill_o,
  input  logic          fill_credit_i,

  output logic          ack_valid_o,
  output adl_fab_ack_t  ack_o,
  input  logic          ack_credit_i,

  output logic          snp_valid_o,
  output adl_fab_snp_t  snp_o,
  input  logic          snp_credit_i,

  input  logic          rsp_valid_i,
  input  adl_fab_rsp_t  rsp_i,
  output logic          rsp_credit_o,

  input  logic          dat_valid_i,
  input  adl_fab_dat_t  dat_i,
  output logic          dat_wb_credit_o,
  output logic          dat_snp_credit_o,

  input  logic          peer_req_valid_i[NumPeers],
  input  peer_req_t     peer_req_i[NumPeers],
  output logic          peer_grant_valid_o[NumPeers],
  output peer_grant_t   peer_grant_o[NumPeers],
  output logic          peer_snp_valid_o[NumPeers],
  output peer_snp_t     peer_snp_o[NumPeers],
  input  logic          peer_rsp_valid_i[NumPeers],
  input  peer_rsp_t     peer_rsp_i[NumPeers]
);

  localparam int unsigned NumSnoopIds = 2 ** SnoopIdWidth;
  localparam int unsigned NumSlots = 64;

  typedef enum int {
    PhaseSnoop,
    PhaseGrant,
    PhaseFill,
    PhaseAck
  } phase_e;

  // one coherence transaction, serialized per line
  typedef struct {
    bit              valid;
    int unsigned     agent;
    bit              exclusive;
    line_t           line;
    int unsigned     mshr;
    longint unsigned arrival;
    longint unsigned ready_at;
    phase_e          phase;
    int unsigned     waits;
    adl_mesi_e       grant;
    bit              error;
  } txn_t;

  typedef struct {
    int unsigned     agent;
    bit              exclusive;
    line_t           line;
    int unsigned     mshr;
    longint unsigned arrival;
    bit              tx;
    bit              directory;
  } request_t;

  typedef struct {
    bit              valid;
    int              slot;
    line_t           line;
    adl_snp_op_e     op;
    bit              was_owner;
    bit              was_holder;
    bit              write_back_open;
    bit              answered;
    bit              data_due;
    bit              starved;
    longint unsigned sent;
    int unsigned     note;
  } snoop_t;

  typedef struct {
    int          slot;
    line_t       line;
    adl_snp_op_e op;
    bit          tx;
  } snoop_out_t;

  typedef struct {
    bit          requested;
    bit          has_data;
    adl_req_op_e op;
    line_t       line;
    line_data_t  data;
  } write_back_t;

  typedef struct {
    int unsigned     id;
    line_t           line;
    longint unsigned ready_at;
  } ack_out_t;

  // a message of the ordered line, held until its turn
  typedef enum int {
    TakeSnoopResponse,
    TakeSnoopData,
    TakeWriteBack
  } take_e;

  typedef struct {
    take_e        kind;
    int unsigned  id;
    adl_fab_rsp_t response;
    line_data_t   data;
  } held_t;

  typedef struct {
    line_t           line;
    adl_snp_op_e     op;
    bit              was_owner;
    adl_mesi_e       state;
    bit              data;
    longint unsigned sent;
    longint unsigned answered;
    bit              req_tx;
  } snoop_record_t;

  // knobs, see the plusargs in the initial block
  int unsigned req_depth = 4;
  int unsigned rsp_depth = 4;
  int unsigned dat_wb_depth = 2;
  int unsigned dat_snp_depth = 2;
  int unsigned credit_hold_permille = 0;
  bit          hold_req = 1'b0;
  bit          hold_rsp = 1'b0;
  bit          hold_dat_wb = 1'b0;
  bit          hold_dat_snp = 1'b0;
  int unsigned miss_latency_min = 20;
  int unsigned miss_latency_max = 60;
  int unsigned peer_latency_min = 1;
  int unsigned peer_latency_max = 8;
  int unsigned fill_error_permille = 0;
  line_t       forced_errors[$];
  int unsigned ack_delay = 0;
  int unsigned link_delay = 0;
  int unsigned probe_permille = 0;
  int unsigned probe_inval_permille = 500;
  int unsigned probe_tx_permille = 0;
  int unsigned abort_probe_permille = 0;
  line_t       probe_pool[$];
  bit          hold_snoops = 1'b0;
  bit          peer_hold[line_t];
  bit          peer_release_armed = 1'b0;
  line_t       peer_release_line = '0;
  bit          trace = 1'b0;
  int unsigned age_limit = 5000;

  // With order_armed, the snoop responses, snoop data and write-backs of order_line are taken in
  // the order of order_plan, one a cycle, each once it has arrived. The rest follow in arrival order.
  bit          order_armed = 1'b0;
  line_t       order_line = '0;
  take_e       order_plan[$];
  held_t       order_held[$];
  take_e       order_taken[$];
  bit          order_rsp_done[int];
  bit          order_data_done[int];

  // directory and L2
  int unsigned hold[line_t][NumAgents];
  line_data_t  l2[line_t];
  int unsigned owned_grants[line_t];
  int unsigned write_backs_seen[line_t];

  txn_t        slots[NumSlots];
  request_t    requests[$];
  int          busy[line_t];
  snoop_t      snoops[NumSnoopIds];
  bit          snoop_tx[NumSnoopIds];
  snoop_out_t  snoop_queue[$];
  int          fill_queue[$];
  int          peer_snoop_slots[NumPeers][$];
  peer_snp_t   peer_snoop_queue[NumPeers][$];
  write_back_t write_backs[2 ** TxnIdWidth];
  ack_out_t    ack_queue[$];
  bit          mshr_busy[2 ** TxnIdWidth];
  bit          peer_granted[NumPeers];

  // link and credits
  bit          link_up = 1'b0;
  int unsigned link_wait = 0;
  int unsigned fill_credits = 0;
  int unsigned ack_credits = 0;
  int unsigned snp_credits = 0;
  int unsigned req_avail = 0;
  int unsigned rsp_avail = 0;
  int unsigned wb_avail = 0;
  int unsigned snpd_avail = 0;
  int unsigned req_owed = 0;
  int unsigned rsp_owed = 0;
  int unsigned wb_owed = 0;
  int unsigned snpd_owed = 0;

  // measurement
  bit              measure = 1'b0;
  longint unsigned measure_cycles = 0;
  longint unsigned measure_busy_sum = 0;
  longint unsigned measure_held_sum = 0;
  int unsigned     reads_in_flight = 0;
  longint unsigned dut_reads = 0;
  longint unsigned dut_unique_reads = 0;
  longint unsigned dut_fills = 0;
  longint unsigned dut_error_fills = 0;
  longint unsigned error_acks = 0;
  longint unsigned dut_snoops = 0;
  longint unsigned dut_snoop_data = 0;
  longint unsigned dut_write_backs = 0;
  longint unsigned probes_done = 0;
  int unsigned     max_snoop_latency = 0;
  adl_mesi_e       last_fill_state = MesiI;
  line_t           last_fill_line = '0;
  longint unsigned comp_acks = 0;
  line_t           last_read_line = '0;
  longint unsigned late_write_backs = 0;
  longint unsigned lost_at_reset = 0;
  longint unsigned abort_lines_checked = 0;
  longint unsigned abort_lines_probed = 0;
  int unsigned     line_reads[line_t];
  int unsigned     line_unique_reads[line_t];
  snoop_record_t   snoop_log[$];

  initial begin
    hn_link_ready_o = 1'b0;
    req_credit_o = 1'b0;
    fill_valid_o = 1'b0;
    fill_o = '0;
    ack_valid_o = 1'b0;
    ack_o = '0;
    snp_valid_o = 1'b0;
    snp_o = '0;
    rsp_credit_o = 1'b0;
    dat_wb_credit_o = 1'b0;
    dat_snp_credit_o = 1'b0;
    for (int p = 0; p < NumPeers; p++) begin
      peer_grant_valid_o[p] = 1'b0;
      peer_grant_o[p] = '0;
      peer_snp_valid_o[p] = 1'b0;
      peer_snp_o[p] = '0;
    end
    void'($value$plusargs("hn_req_depth=%d", req_depth));
    void'($value$plusargs("hn_rsp_depth=%d", rsp_depth));
    void'($value$plusargs("hn_dat_wb_depth=%d", dat_wb_depth));
    void'($value$plusargs("hn_dat_snp_depth=%d", dat_snp_depth));
    void'($value$plusargs("credit_hold=%d", credit_hold_permille));
    void'($value$plusargs("miss_latency_min=%d", miss_latency_min));
    void'($value$plusargs("miss_latency_max=%d", miss_latency_max));
    void'($value$plusargs("fill_error=%d", fill_error_permille));
    void'($value$plusargs("ack_delay=%d", ack_delay));
    void'($value$plusargs("link_delay=%d", link_delay));
    void'($value$plusargs("watchdog=%d", age_limit));
    trace = $test$plusargs("trace_fabric");
    clear();
  end

  function automatic line_data_t l2_line(line_t line);
    if (l2.exists(line)) return l2[line];
    return tb_model_pkg::initial_line(line);
  endfunction

  function automatic void l2_put(line_t line, line_data_t data);
    l2[line] = data;
  endfunction

  function automatic int unsigned holder(line_t line, int unsigned agent);
    if (!hold.exists(line)) return HoldNone;
    return hold[line][agent];
  endfunction

  function automatic int owner_of(line_t line);
    for (int a = 0; a < NumAgents; a++) if (holder(line, a) == HoldOwned) return a;
    return -1;
  endfunction

  // single writer: one agent in E/M and nobody else, or any number in S
  function automatic void set_hold(line_t line, int unsigned agent, int unsigned state);
    int owners;
    int sharers;
    if (!hold.exists(line)) for (int a = 0; a < NumAgents; a++) hold[line][a] = HoldNone;
    hold[line][agent] = state;
    owners = 0;
    sharers = 0;
    for (int a = 0; a < NumAgents; a++) begin
      if (hold[line][a] == HoldOwned) owners++;
      if (hold[line][a] == HoldShared) sharers++;
    end
    if (owners > 1 || (owners == 1 && sharers > 0)) begin
      fail($sformatf("single writer broken on line 0x%h: owners %0d sharers %0d after agent %0d took %0d",
                     line, owners, sharers, agent, state));
    end
  endfunction

  function automatic void clear();
    /*verilator unroll_disable*/
    for (int s = 0; s < NumSlots; s++) slots[s].valid = 1'b0;
    /*verilator unroll_disable*/
    for (int s = 0; s < NumSnoopIds; s++) snoops[s].valid = 1'b0;
    /*verilator unroll_disable*/
    for (int w = 0; w < 2 ** TxnIdWidth; w++) begin
      write_backs[w].requested = 1'b0;
      write_backs[w].has_data = 1'b0;
      mshr_busy[w] = 1'b0;
    end
    requests.delete();
    busy.delete();
    peer_hold.delete();
    peer_release_armed = 1'b0;
    snoop_queue.delete();
    fill_queue.delete();
    for (int p = 0; p < NumPeers; p++) begin
      peer_snoop_slots[p].delete();
      peer_snoop_queue[p].delete();
    end
    ack_queue.delete();
    order_armed = 1'b0;
    order_plan.delete();
    order_held.delete();
    order_rsp_done.delete();
    order_data_done.delete();
    hold.delete();
    owned_grants.delete();
    write_backs_seen.delete();
    link_up = 1'b0;
    link_wait = link_delay;
    fill_credits = 0;
    ack_credits = 0;
    snp_credits = 0;
    req_avail = 0;
    rsp_avail = 0;
    wb_avail = 0;
    snpd_avail = 0;
    req_owed = 0;
    rsp_owed = 0;
    wb_owed = 0;
    snpd_owed = 0;
    reads_in_flight = 0;
  endfunction

  // Reset with the block. The core discards every line and buffer and sends nothing it still
  // owes, while the L2 keeps what it has taken, so after the reset the L2 copy is memory. A line
  // may differ from the golden one only where the core could hold newer data: it is listed as
  // owner, or its SNP_RSP announced a data beat that has not arrived.
  function automatic void reset_state();
    bit lost[line_t];
    bit touched[line_t];
    int differs;
    foreach (hold[line]) if (hold[line][AgentDut] == HoldOwned) lost[line] = 1'b1;
    /*verilator unroll_disable*/
    for (int s = 0; s < NumSnoopIds; s++) begin
      if (snoops[s].valid && snoops[s].answered && snoops[s].data_due) lost[snoops[s].line] = 1'b1;
    end
    foreach (tb_model_pkg::golden_value[address]) touched[line_of(address)] = 1'b1;
    foreach (touched[line]) begin
      if (lost.exists(line)) continue;
      differs = tb_model_pkg::first_difference(line, l2_line(line));
      if (differs >= 0) begin
        fail($sformatf("reset: L2 copy of line 0x%h byte %0d differs from the golden value with no newer copy in the core",
                       line, differs));
      end
    end
    foreach (lost[line]) begin
      if (tb_model_pkg::first_difference(line, l2_line(line)) >= 0) lost_at_reset++;
      tb_model_pkg::adopt_line(line, l2_line(line));
    end
    clear();
  endfunction

  function automatic int active_count();
    int count;
    count = 0;
    /*verilator unroll_disable*/
    for (int s = 0; s < NumSlots; s++) if (slots[s].valid) count++;
    return count;
  endfunction

  function automatic bit idle();
    bit quiet;
    quiet = active_count() == 0 && requests.size() == 0 && ack_queue.size() == 0 && order_held.size() == 0;
    /*verilator unroll_disable*/
    for (int w = 0; w < 2 ** TxnIdWidth; w++) if (write_backs[w].requested) quiet = 1'b0;
    return quiet;
  endfunction

  function automatic void dump();
    /*verilator unroll_disable*/
    for (int s = 0; s < NumSlots; s++) begin
      if (slots[s].valid) info($sformatf("home: line %h agent %0d %s phase %s waits %0d since %0d", slots[s].line,
                                         slots[s].agent, slots[s].exclusive ? "unique" : "shared",
                                         slots[s].phase.name(), slots[s].waits, slots[s].arrival));
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < NumSnoopIds; s++) begin
      if (snoops[s].valid) info($sformatf("home: snoop %0d line %h answered %0d data due %0d", s, snoops[s].line,
                                          snoops[s].answered, snoops[s].data_due));
    end
    info($sformatf("home: queued requests %0d snoops %0d fills %0d acks %0d, credits fill %0d ack %0d snoop %0d",
                   requests.size(), snoop_queue.size(), fill_queue.size(), ack_queue.size(), fill_credits,
                   ack_credits, snp_credits));
    foreach (order_held[i]) info($sformatf("home: held %s id %0d of line %h", order_held[i].kind.name(),
                                           order_held[i].id, order_line));
  endfunction

  function automatic int alloc_slot();
    /*verilator unroll_disable*/
    for (int s = 0; s < NumSlots; s++) if (!slots[s].valid) return s;
    fail("home node transaction table full");
    return -1;
  endfunction

  function automatic int unsigned latency_for(int unsigned agent);
    if (agent == AgentDut) return urange(miss_latency_min, miss_latency_max);
    if (agent == AgentHome) return 0;
    return urange(peer_latency_min, peer_latency_max);
  endfunction

  function automatic void start_transaction(request_t request, bit probe_inval);
    int slot;
    int unsigned state;
    slot = alloc_slot();
    slots[slot] = '{valid: 1'b1, agent: request.agent, exclusive: request.exclusive, line: request.line,
                    mshr: request.mshr, arrival: request.arrival, ready_at: 0, phase: PhaseSnoop,
                    waits: 0, grant: MesiI, error: 1'b0};
    busy[request.line] = slot;
    for (int a = 0; a < NumAgents; a++) begin
      if (a == request.agent || a == AgentHome) continue;
      state = holder(request.line, a);
      if (request.agent == AgentHome) begin
        if (a != AgentDut) continue;
        if (request.directory && (state == HoldNone || (!request.exclusive && !probe_inval && state != HoldOwned))) continue;
      end else if (state == HoldNone || (!request.exclusive && state != HoldOwned)) begin
        continue;
      end
      slots[slot].waits++;
      if (a == AgentDut) begin
        snoop_queue.push_back('{slot: slot, line: request.line,
                                op: (request.exclusive || probe_inval) ? SnpInval : SnpShared, tx: request.tx});
      end else begin
        peer_snoop_queue[a-1].push_back('{op: request.exclusive ? SnpInval : SnpShared, line: request.line});
        peer_snoop_slots[a-1].push_back(slot);
      end
    end
  endfunction

  // requests start in arrival order per line, and wait while the transaction table is full
  function automatic void start_requests();
    bit blocked[line_t];
    int index;
    index = 0;
    while (index < requests.size() && active_count() < NumSlots) begin
      if (busy.exists(requests[index].line) || blocked.exists(requests[index].line)) begin
        blocked[requests[index].line] = 1'b1;
        index++;
      end else begin
        start_transaction(requests[index], 1'b0);
        requests.delete(index);
      end
    end
  endfunction

  function automatic void finish(int slot);
    busy.delete(slots[slot].line);
    slots[slot].valid = 1'b0;
  endfunction

  function automatic void snoop_answered(int slot);
    if (slots[slot].waits == 0) fail("snoop answer for a transaction that waits for none");
    slots[slot].waits--;
  endfunction

  function automatic void grant_hold(int slot);
    line_t line;
    int unsigned agent;
    line = slots[slot].line;
    agent = slots[slot].agent;
    if (slots[slot].grant == MesiE) begin
      for (int a = 0; a < NumAgents; a++) begin
        if (a != agent && holder(line, a) != HoldNone) begin
          fail($sformatf("line 0x%h granted E to agent %0d while agent %0d still holds it", line, agent, a));
        end
      end
      set_hold(line, agent, HoldOwned);
      if (agent == AgentDut) owned_grants[line] = (owned_grants.exists(line) ? owned_grants[line] : 0) + 1;
    end else begin
      set_hold(line, agent, HoldShared);
    end
    if (agent == AgentDut) begin
      tb_model_pkg::set_holder(line, AgentDut, slots[slot].grant == MesiE ? HoldOwned : HoldShared,
                               $sformatf("fill of line 0x%h granted %s", line, slots[slot].grant.name()));
    end
  endfunction

  function automatic adl_mesi_e grant_state(int slot);
    if (slots[slot].exclusive) return MesiE;
    for (int a = 0; a < NumAgents; a++) begin
      if (a != slots[slot].agent && holder(slots[slot].line, a) != HoldNone) return MesiS;
    end
    return MesiE;
  endfunction

  // a line the core still waits to receive cannot be dirty in it
  function automatic bit read_before_fill(line_t line);
    foreach (requests[i]) if (requests[i].agent == AgentDut && requests[i].line == line) return 1'b1;
    /*verilator unroll_disable*/
    for (int s = 0; s < NumSlots; s++) begin
      if (slots[s].valid && slots[s].agent == AgentDut && slots[s].line == line && slots[s].phase != PhaseAck)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // receive side
  function automatic void take_request(adl_fab_req_t request);
    if (request.op == ReqRdShared || request.op == ReqRdUnique) begin
      if (32'(request.id) >= MshrCount) fail($sformatf("read with id %0d beyond the MSHRs", request.id));
      if (mshr_busy[request.id]) fail($sformatf("MSHR id %0d reused before its COMP_ACK", request.id));
      /*verilator unroll_disable*/
      for (int w = 0; w < 2 ** TxnIdWidth; w++) begin
        if (write_backs[w].requested && write_backs[w].line == request.addr) begin
          fail($sformatf("read of line 0x%h while its write-back %0d is not acknowledged", request.addr, w));
        end
      end
      mshr_busy[request.id] = 1'b1;
      last_read_line = request.addr;
      requests.push_back('{agent: AgentDut, exclusive: request.op == ReqRdUnique, line: request.addr,
                           mshr: 32'(request.id), arrival: cycle, tx: 1'b0, directory: 1'b1});
      reads_in_flight++;
      dut_reads++;
      line_reads[request.addr] = (line_reads.exists(request.addr) ? line_reads[request.addr] : 0) + 1;
      if (request.op == ReqRdUnique) begin
        dut_unique_reads++;
        line_unique_reads[request.addr] =
            (line_unique_reads.exists(request.addr) ? line_unique_reads[request.addr] : 0) + 1;
      end
    end else begin
      if (32'(request.id) >= WriteBackCount) fail($sformatf("write-back with id %0d beyond the buffer", request.id));
      if (write_backs[request.id].requested) fail($sformatf("write-back id %0d reused before WB_ACK", request.id));
      if (read_before_fill(request.addr)) begin
        fail($sformatf("write-back of line 0x%h while a read of it waits for its fill", request.addr));
      end
      write_backs[request.id] = '{requested: 1'b1, has_data: 1'b0, op: request.op, line: request.addr, data: '0};
      if (request.op == ReqWrBack) begin
        tb_model_pkg::set_holder(request.addr, AgentDut, HoldNone, "WR_BACK");
        if (!write_backs_seen.exists(request.addr)) write_backs_seen[request.addr] = 0;
        write_backs_seen[request.addr]++;
        if (!owned_grants.exists(request.addr) || write_backs_seen[request.addr] > owned_grants[request.addr]) begin
          fail($sformatf("WR_BACK of line 0x%h without a matching E grant", request.addr));
        end
      end
      dut_write_backs++;
    end
  endfunction

  function automatic void take_write_back(int unsigned id);
    line_t line;
    line = write_backs[id].line;
    if (holder(line, AgentDut) == HoldOwned) begin
      tb_model_pkg::dut_data_out(line, write_backs[id].data, "write-back data");
      l2[line] = write_backs[id].data;
      if (write_backs[id].op == ReqWrBack) set_hold(line, AgentDut, HoldNone);
    end else begin
      tb_model_pkg::tx_leak_check(line, write_backs[id].data, "write-back data dropped by the home node");
      late_write_backs++;
    end
    ack_queue.push_back('{id: id, line: line, ready_at: cycle + 64'(ack_delay)});
  endfunction

  function automatic void take_response(adl_fab_rsp_t response);
    int found;
    if (response.op == RspCompAck) begin
      found = -1;
      /*verilator unroll_disable*/
      for (int s = 0; s < NumSlots; s++) begin
        if (slots[s].valid && slots[s].agent == AgentDut && slots[s].phase == PhaseAck &&
            slots[s].mshr == 32'(response.id)) begin
          found = s;
        end
      end
      if (found < 0) fail($sformatf("COMP_ACK with id %0d and no fill waiting for it", response.id));
      if (slots[found].error) begin
        tb_model_pkg::fill_error_acked(slots[found].line);
        error_acks++;
      end
      mshr_busy[response.id] = 1'b0;
      comp_acks++;
      if (peer_release_armed && slots[found].line == peer_release_line) begin
        peer_release_armed = 1'b0;
        peer_hold.delete();
      end
      finish(found);
    end else begin
      if (!snoops[response.id].valid || snoops[response.id].answered) begin
        fail($sformatf("SNP_RSP with snoop id %0d, which is not outstanding", response.id));
      end
      check_snoop_response(response);
      if (order_armed && snoops[response.id].line == order_line) begin
        order_held.push_back('{kind: TakeSnoopResponse, id: 32'(response.id), response: response, data: '0});
      end else begin
        apply_snoop_response(response, 1'b1);
      end
    end
  endfunction

  function automatic void check_snoop_response(adl_fab_rsp_t response);
    snoop_t snoop;
    int unsigned latency;
    int unsigned bound;
    snoop = snoops[response.id];
    if (snoop.op == SnpInval && response.state != MesiI) begin
      fail($sformatf("SNP_INVAL of line 0x%h answered %s", snoop.line, response.state.name()));
    end
    if (snoop.op == SnpShared && response.state != MesiI && response.state != MesiS) begin
      fail($sformatf("SNP_SHARED of line 0x%h answered %s", snoop.line, response.state.name()));
    end
    if (response.data && !snoop.was_owner && !snoop.write_back_open) begin
      fail($sformatf("snoop of line 0x%h answered with data by a core that neither owned it nor had its write-back open",
                     snoop.line));
    end
    if (response.state == MesiS && !snoop.was_holder) begin
      fail($sformatf("snoop of line 0x%h answered S by a core that holds no copy", snoop.line));
    end

    // a snoop is accepted in the cycle it is valid at the port
    latency = int'(cycle - snoop.sent) - 1;
    bound = 8;
    if (latency > max_snoop_latency) max_snoop_latency = latency;
    if (!snoop.starved && latency > bound) begin
      fail($sformatf("SNP_RSP for line 0x%h came %0d cycles after the snoop (bound %0d)", snoop.line, latency,
                     bound));
    end

    snoops[response.id].answered = 1'b1;
    snoops[response.id].data_due = response.data;
    snoop_log.push_back('{line: snoop.line, op: snoop.op, was_owner: snoop.was_owner, state: response.state,
                          data: response.data, sent: snoop.sent, answered: cycle, req_tx: snoop_tx[response.id]});
    tb_model_pkg::snoop_answered(snoop.note, latency);
  endfunction

  // the directory follows the final state, and a snoop without data is complete
  function automatic void apply_snoop_response(adl_fab_rsp_t response, bit complete);
    line_t line;
    line = snoops[response.id].line;
    set_hold(line, AgentDut, response.state == MesiS ? HoldShared : HoldNone);
    tb_model_pkg::set_holder(line, AgentDut, response.state == MesiS ? HoldShared : HoldNone,
                             $sformatf("SNP_RSP %s", response.state.name()));
    if (complete && !response.data) begin
      snoops[response.id].valid = 1'b0;
      snoop_answered(snoops[response.id].slot);
    end
  endfunction

  // Held messages of the ordered line. A snoop completes once both its SNP_RSP and its data
  // beat have been taken, in whichever order.
  function automatic void arm_order(line_t line, string plan[$]);
    take_e kind;
    order_plan.delete();
    foreach (plan[i]) begin
      kind = kind.first();
      while (kind.name() != plan[i] && kind != kind.last()) kind = kind.next();
      if (kind.name() != plan[i]) fail($sformatf("home node order plan names an unknown message %s", plan[i]));
      order_plan.push_back(kind);
    end
    order_armed = 1'b1;
    order_line = line;
    order_taken.delete();
    order_rsp_done.delete();
    order_data_done.delete();
  endfunction

  function automatic void take_held(held_t item);
    int id;
    id = int'(item.id);
    case (item.kind)
      TakeWriteBack: take_write_back(item.id);
      TakeSnoopResponse: begin
        apply_snoop_response(item.response, 1'b0);
        order_rsp_done[id] = 1'b1;
      end
      default: begin
        tb_model_pkg::dut_data_out(snoops[id].line, item.data, "snoop data");
        l2[snoops[id].line] = item.data;
        dut_snoop_data++;
        order_data_done[id] = 1'b1;
      end
    endcase
    if (item.kind != TakeWriteBack && order_rsp_done.exists(id) &&
        (!snoops[id].data_due || order_data_done.exists(id))) begin
      order_rsp_done.delete(id);
      order_data_done.delete(id);
      snoops[id].valid = 1'b0;
      snoop_answered(snoops[id].slot);
    end
    order_taken.push_back(item.kind);
  endfunction

  function automatic void take_in_order();
    held_t item;
    if (order_plan.size() == 0) begin
      order_armed = 1'b0;
      while (order_held.size() != 0) begin
        item = order_held.pop_front();
        take_held(item);
      end
      return;
    end
    foreach (order_held[i]) begin
      if (order_held[i].kind == order_plan[0]) begin
        item = order_held[i];
        order_held.delete(i);
        void'(order_plan.pop_front());
        take_held(item);
        return;
      end
    end
  endfunction

  function automatic void take_data(adl_fab_dat_t beat);
    if (beat.op == DatWriteBack) begin
      if (beat.id >= 2 ** TxnIdWidth || !write_backs[beat.id].requested || write_backs[beat.id].has_data) begin
        fail($sformatf("write-back data with id %0d and no request waiting for it", beat.id));
      end
      write_backs[beat.id].has_data = 1'b1;
      write_backs[beat.id].data = beat.data;
      if (order_armed && write_backs[beat.id].line == order_line) begin
        order_held.push_back('{kind: TakeWriteBack, id: 32'(beat.id), response: '0, data: beat.data});
      end else begin
        take_write_back(32'(beat.id));
      end
    end else begin
      if (!snoops[beat.id].valid || !snoops[beat.id].answered || !snoops[beat.id].data_due) begin
        fail($sformatf("snoop data with snoop id %0d and no SNP_RSP announcing it", beat.id));
      end
      if (order_armed && snoops[beat.id].line == order_line) begin
        order_held.push_back('{kind: TakeSnoopData, id: 32'(beat.id), response: '0, data: beat.data});
      end else begin
        tb_model_pkg::dut_data_out(snoops[beat.id].line, beat.data, "snoop data");
        l2[snoops[beat.id].line] = beat.data;
        dut_snoop_data++;
        snoops[beat.id].valid = 1'b0;
        snoop_answered(snoops[beat.id].slot);
      end
    end
  endfunction

  function automatic void take_peer_request(int p, peer_req_t request);
    int unsigned agent;
    agent = p + 1;
    if (request.op == PeerWrBack) begin
      if (holder(request.line, agent) == HoldOwned) begin
        tb_model_pkg::check_line(request.line, request.data, $sformatf("write-back of peer %0d", agent));
        l2[request.line] = request.data;
        set_hold(request.line, agent, HoldNone);
      end
    end else begin
      requests.push_back('{agent: agent, exclusive: request.op == PeerRdUnique, line: request.line, mshr: 0,
                           arrival: cycle, tx: request.tx, directory: 1'b1});
    end
  endfunction

  function automatic void take_peer_response(int p, peer_rsp_t response);
    int slot;
    int unsigned agent;
    agent = p + 1;
    if (peer_snoop_slots[p].size() == 0) fail($sformatf("peer %0d answered a snoop it was not sent", agent));
    slot = peer_snoop_slots[p].pop_front();
    if (response.line != slots[slot].line) fail($sformatf("peer %0d answered the wrong line", agent));
    if (response.has_data) begin
      tb_model_pkg::check_line(response.line, response.data, $sformatf("snoop data of peer %0d", agent));
      l2[response.line] = response.data;
    end
    set_hold(response.line, agent, response.state == MesiS ? HoldShared : HoldNone);
    snoop_answered(slot);
  endfunction

  // transaction progress
  function automatic void advance(int slot);
    int unsigned agent;
    line_t line;
    agent = slots[slot].agent;
    line = slots[slot].line;
    if (slots[slot].phase == PhaseSnoop && slots[slot].waits == 0) begin
      slots[slot].phase = PhaseGrant;
      slots[slot].ready_at = slots[slot].arrival + 64'(latency_for(agent));
    end
    if (slots[slot].phase != PhaseGrant || cycle < slots[slot].ready_at) return;
    if (agent == AgentHome) begin
      if (owner_of(line) < 0 || owner_of(line) == AgentDut) begin
        tb_model_pkg::check_line(line, l2_line(line), "home node copy after a probe");
      end
      probes_done++;
      finish(slot);
    end else if (agent == AgentDut) begin
      slots[slot].grant = grant_state(slot);
      slots[slot].phase = PhaseFill;
      fill_queue.push_back(slot);
    end else if (!peer_granted[agent-1] && !peer_hold.exists(line)) begin
      peer_granted[agent-1] = 1'b1;
      slots[slot].grant = grant_state(slot);
      tb_model_pkg::check_line(line, l2_line(line), $sformatf("grant to peer %0d", agent));
      grant_hold(slot);
      peer_grant_o[agent-1] <= '{line: line, state: slots[slot].grant, data: l2_line(line)};
      peer_grant_valid_o[agent-1] <= 1'b1;
      if (trace) info($sformatf("peer %0d granted line %h %s", agent, line, slots[slot].grant.name()));
      finish(slot);
    end
  endfunction

  // send side
  function automatic int free_snoop_id();
    int start;
    start = int'(urange(0, NumSnoopIds - 1));
    /*verilator unroll_disable*/
    for (int step = 0; step < NumSnoopIds; step++) begin
      if (!snoops[(start + step) % NumSnoopIds].valid) return (start + step) % NumSnoopIds;
    end
    return -1;
  endfunction

  function automatic int unsigned snoops_unanswered();
    int unsigned count;
    count = 0;
    /*verilator unroll_disable*/
    for (int s = 0; s < NumSnoopIds; s++) if (snoops[s].valid && !snoops[s].answered) count++;
    return count;
  endfunction

  function automatic void send_snoop();
    int id;
    snoop_out_t out;
    if (snoop_queue.size() == 0 || snp_credits == 0 || hold_snoops) return;
    id = free_snoop_id();
    if (id < 0) return;
    out = snoop_queue.pop_front();
    snoops[id] = '{valid: 1'b1, slot: out.slot, line: out.line, op: out.op,
                   was_owner: holder(out.line, AgentDut) == HoldOwned,
                   was_holder: holder(out.line, AgentDut) != HoldNone,
                   write_back_open: write_back_open(out.line), answered: 1'b0, data_due: 1'b0,
                   starved: 1'b0, sent: cycle, note: tb_model_pkg::snoop_sent(out.line, out.op, out.tx, cycle + 1)};
    snoop_tx[id] = out.tx;
    snp_o <= '{op: out.op, id: SnoopIdWidth'(id), req_tx: out.tx, addr: out.line};
    if (trace) info($sformatf("fabric SNP %s id %0d req_tx %0d line %h", out.op.name(), id, out.tx, out.line));
    snp_valid_o <= 1'b1;
    snp_credits--;
    dut_snoops++;
  endfunction

  function automatic void send_fill();
    int slot;
    line_t line;
    bit error;
    adl_fab_fill_t fill;
    if (fill_queue.size() == 0 || fill_credits == 0) return;
    slot = fill_queue.pop_front();
    line = slots[slot].line;
    error = chance(fill_error_permille);
    foreach (forced_errors[i]) begin
      if (forced_errors[i] == line) begin
        error = 1'b1;
        forced_errors.delete(i);
        break;
      end
    end
    fill.id = TxnIdWidth'(slots[slot].mshr);
    fill.state = slots[slot].grant;
    fill.error = error;
    tb_model_pkg::fills_seen++;
    if (error) begin
      /*verilator unroll_disable*/
      for (int w = 0; w < LineBits / 64; w++) fill.data[64*w+:64] = rng64();
      tb_model_pkg::fill_error_sent(line);
      set_hold(line, AgentDut, HoldNone);
      tb_model_pkg::set_holder(line, AgentDut, HoldNone, "errored fill");
      dut_error_fills++;
    end else begin
      fill.data = l2_line(line);
      tb_model_pkg::check_line(line, fill.data, "fill to the core");
      grant_hold(slot);
    end
    slots[slot].error = error;
    slots[slot].phase = PhaseAck;
    fill_o <= fill;
    fill_valid_o <= 1'b1;
    if (trace) begin
      info($sformatf("fabric FILL id %0d line %h state %s error %0d", fill.id, line, fill.state.name(), error));
    end
    fill_credits--;
    reads_in_flight--;
    dut_fills++;
    last_fill_state = fill.state;
    last_fill_line = line;
  endfunction

  function automatic bit fill_pending(line_t line);
    if (!busy.exists(line)) return 1'b0;
    return slots[busy[line]].agent == AgentDut && slots[busy[line]].phase == PhaseAck;
  endfunction

  // nothing else goes to the core for a line between its fill and the COMP_ACK
  function automatic void send_ack();
    if (ack_credits == 0) return;
    foreach (ack_queue[i]) begin
      if (ack_queue[i].ready_at <= cycle && !fill_pending(ack_queue[i].line)) begin
        ack_o <= '{id: TxnIdWidth'(ack_queue[i].id)};
        if (trace) info($sformatf("fabric WB_ACK id %0d line %h", ack_queue[i].id, ack_queue[i].line));
        ack_valid_o <= 1'b1;
        write_backs[ack_queue[i].id].requested = 1'b0;
        write_backs[ack_queue[i].id].has_data = 1'b0;
        ack_queue.delete(i);
        ack_credits--;
        return;
      end
    end
  endfunction

  // Home-initiated snoop for the directed snoop tests. It reaches the core whatever the
  // directory says, which a real home node never does. An invalidating probe is marked as exclusive.
  function automatic void probe(line_t line, bit inval = 1'b0, bit tx = 1'b0);
    requests.push_back('{agent: AgentHome, exclusive: inval, line: line, mshr: 0, arrival: cycle, tx: tx,
                         directory: 1'b0});
  endfunction

  // The same as a directory would send it: SNP_SHARED only to an owner, SNP_INVAL to any holder.
  // Without a snoop the probe still checks the L2 copy.
  function automatic void probe_directory(line_t line, bit inval = 1'b0, bit tx = 1'b0);
    requests.push_back('{agent: AgentHome, exclusive: inval, line: line, mshr: 0, arrival: cycle, tx: tx,
                         directory: 1'b1});
  endfunction

  // After an abort, a line the transaction wrote holds its earlier value in the L2, unless a cache
  // owns a copy. A copy owned by the core is probed, and the probe checks what comes back.
  function automatic void check_after_abort(line_t line);
    int owner;
    owner = owner_of(line);
    if (owner < 0) begin
      /*verilator unroll_disable*/
      for (int s = 0; s < NumSnoopIds; s++) if (snoops[s].valid && snoops[s].line == line && snoops[s].data_due) return;
      tb_model_pkg::check_line(line, l2_line(line), "L2 copy of a line written by an aborted transaction");
      abort_lines_checked++;
    end else if (owner == AgentDut && abort_probe_permille != 0 && chance(abort_probe_permille)) begin
      probe_directory(line, chance(500));
      abort_lines_probed++;
    end
  endfunction

  function automatic int unsigned reads_of(line_t line);
    return line_reads.exists(line) ? line_reads[line] : 0;
  endfunction

  function automatic int unsigned unique_reads_of(line_t line);
    return line_unique_reads.exists(line) ? line_unique_reads[line] : 0;
  endfunction

  function automatic bit write_back_open(line_t line);
    /*verilator unroll_disable*/
    for (int w = 0; w < 2 ** TxnIdWidth; w++) if (write_backs[w].requested && write_backs[w].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned write_backs_unacked();
    int unsigned count;
    count = 0;
    /*verilator unroll_disable*/
    for (int w = 0; w < 2 ** TxnIdWidth; w++) if (write_backs[w].requested) count++;
    return count;
  endfunction

  function automatic void start_probe();
    line_t line;
    if (probe_pool.size() == 0 || snoop_queue.size() != 0 || !chance(probe_permille)) return;
    if (active_count() >= NumSlots) return;
    line = probe_pool[urange(0, probe_pool.size() - 1)];
    if (busy.exists(line)) return;
    foreach (requests[i]) if (requests[i].line == line) return;

    start_transaction('{agent: AgentHome, exclusive: 1'b0, line: line, mshr: 0, arrival: cycle,
                        tx: probe_tx_permille != 0 && chance(probe_tx_permille), directory: 1'b1},
                      chance(probe_inval_permille));
  endfunction

  // one credit per cycle and pool, held back at random for backpressure
  function automatic bit return_credit(ref int unsigned owed, ref int unsigned avail, input bit hold_pool);
    if (owed == 0 || hold_pool || chance(credit_hold_permille)) return 1'b0;
    owed--;
    avail++;
    return 1'b1;
  endfunction

  function automatic void check_credit(string pool, int unsigned count, int unsigned depth);
    if (count > depth) fail($sformatf("core returned %0d %s credits, more than its depth %0d", count, pool, depth));
  endfunction

  function automatic void trace_inputs();
    if (req_valid_i) info($sformatf("fabric REQ %s id %0d line %h", req_i.op.name(), req_i.id, req_i.addr));
    if (rsp_valid_i) info($sformatf("fabric RSP %s id %0d state %s data %0d", rsp_i.op.name(), rsp_i.id,
                                    rsp_i.state.name(), rsp_i.data));
    if (dat_valid_i) info($sformatf("fabric DAT %s id %0d", dat_i.op.name(), dat_i.id));
    for (int p = 0; p < NumPeers; p++) begin
      if (peer_req_valid_i[p]) info($sformatf("peer %0d request %s line %h", p + 1, peer_req_i[p].op.name(),
                                               peer_req_i[p].line));
      if (peer_rsp_valid_i[p]) info($sformatf("peer %0d snoop answer line %h state %s data %0d", p + 1,
                                               peer_rsp_i[p].line, peer_rsp_i[p].state.name(),
                                               peer_rsp_i[p].has_data));
    end
  endfunction

  always @(posedge clk_i) begin
    bit link_now;
    bit credit[4];
    peer_snp_t peer_snoop;
    if (!rst_ni) begin
      hn_link_ready_o <= 1'b0;
      req_credit_o <= 1'b0;
      fill_valid_o <= 1'b0;
      ack_valid_o <= 1'b0;
      snp_valid_o <= 1'b0;
      rsp_credit_o <= 1'b0;
      dat_wb_credit_o <= 1'b0;
      dat_snp_credit_o <= 1'b0;
      for (int p = 0; p < NumPeers; p++) begin
        peer_grant_valid_o[p] <= 1'b0;
        peer_snp_valid_o[p] <= 1'b0;
      end
    end else begin
      fill_valid_o <= 1'b0;
      ack_valid_o <= 1'b0;
      snp_valid_o <= 1'b0;
      req_credit_o <= 1'b0;
      rsp_credit_o <= 1'b0;
      dat_wb_credit_o <= 1'b0;
      dat_snp_credit_o <= 1'b0;
      for (int p = 0; p < NumPeers; p++) begin
        peer_grant_valid_o[p] <= 1'b0;
        peer_snp_valid_o[p] <= 1'b0;
        peer_granted[p] = 1'b0;
      end

      // link
      if (!hn_link_ready_o) begin
        if (link_wait == 0) hn_link_ready_o <= 1'b1;
        else link_wait--;
      end
      link_now = link_ready_i && hn_link_ready_o;
      if (link_up && !link_ready_i) fail("link_ready_o dropped outside reset");
      if (!link_now) begin
        if (fill_credit_i || ack_credit_i || snp_credit_i) fail("core returned a credit before link up");
        if (req_valid_i || rsp_valid_i || dat_valid_i) fail("core sent a fabric message before link up");
      end
      if (link_now && !link_up) begin
        link_up = 1'b1;
        req_owed = req_depth;
        rsp_owed = rsp_depth;
        wb_owed = dat_wb_depth;
        snpd_owed = dat_snp_depth;
      end

      // credits from the core
      if (fill_credit_i) fill_credits++;
      if (ack_credit_i) ack_credits++;
      if (snp_credit_i) snp_credits++;
      check_credit("fill", fill_credits, FillDepth);
      check_credit("WB_ACK", ack_credits, AckDepth);
      check_credit("snoop", snp_credits, SnoopDepth);

      // messages from the core, responses ahead of requests so an MSHR id can be reused at once
      if (trace) trace_inputs();
      if (rsp_valid_i) begin
        if (rsp_avail == 0) fail("RSP sent without a credit");
        rsp_avail--;
        rsp_owed++;
        take_response(rsp_i);
      end
      if (req_valid_i) begin
        if (req_avail == 0) fail("REQ sent without a credit");
        req_avail--;
        req_owed++;
        take_request(req_i);
      end
      if (dat_valid_i) begin
        if (dat_i.op == DatWriteBack) begin
          if (wb_avail == 0) fail("write-back data sent without a credit");
          wb_avail--;
          wb_owed++;
        end else begin
          if (snpd_avail == 0) fail("snoop data sent without a credit");
          snpd_avail--;
          snpd_owed++;
        end
        take_data(dat_i);
      end

      // a snoop credit follows the SNP_RSP that freed it
      if (snp_credits + snoops_unanswered() > SnoopDepth) begin
        fail($sformatf("core gave a snoop credit with %0d snoops unanswered", snoops_unanswered()));
      end

      // peers
      for (int p = 0; p < NumPeers; p++) begin
        if (peer_rsp_valid_i[p]) take_peer_response(p, peer_rsp_i[p]);
        if (peer_req_valid_i[p]) take_peer_request(p, peer_req_i[p]);
      end

      // snoops whose response may be late only for lack of a credit
      /*verilator unroll_disable*/
      for (int s = 0; s < NumSnoopIds; s++) begin
        if (snoops[s].valid && !snoops[s].answered && rsp_avail == 0) snoops[s].starved = 1'b1;
      end

      if (order_armed) take_in_order();

      // lines of aborted transactions
      while (tb_model_pkg::abort_lines.size() != 0) check_after_abort(tb_model_pkg::abort_lines.pop_front());

      // transactions
      /*verilator unroll_disable*/
      for (int s = 0; s < NumSlots; s++) if (slots[s].valid) advance(s);
      start_requests();
      start_probe();
      /*verilator unroll_disable*/
      for (int s = 0; s < NumSlots; s++) begin
        if (slots[s].valid && cycle - slots[s].arrival > 64'(age_limit)) begin
          fail($sformatf("home node transaction on line 0x%h from agent %0d stuck in phase %s for %0d cycles",
                         slots[s].line, slots[s].agent, slots[s].phase.name(), cycle - slots[s].arrival));
        end
      end

      // outputs to the core and the peers
      send_snoop();
      send_fill();
      send_ack();
      for (int p = 0; p < NumPeers; p++) begin
        if (peer_snoop_queue[p].size() != 0) begin
          peer_snoop = peer_snoop_queue[p].pop_front();
          peer_snp_o[p] <= peer_snoop;
          peer_snp_valid_o[p] <= 1'b1;
        end
      end

      // credits to the core
      if (link_up) begin
        credit[0] = return_credit(req_owed, req_avail, hold_req);
        credit[1] = return_credit(rsp_owed, rsp_avail, hold_rsp);
        credit[2] = return_credit(wb_owed, wb_avail, hold_dat_wb);
        credit[3] = return_credit(snpd_owed, snpd_avail, hold_dat_snp);
        req_credit_o <= credit[0];
        rsp_credit_o <= credit[1];
        dat_wb_credit_o <= credit[2];
        dat_snp_credit_o <= credit[3];
      end

      if (measure) begin
        measure_cycles++;
        measure_busy_sum += 64'(reads_in_flight);
        for (int id = 0; id < MshrCount; id++) if (mshr_busy[id]) measure_held_sum++;
      end
    end
  end

endmodule
