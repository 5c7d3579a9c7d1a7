module tb_core
  import adl_pkg::*;
  import tb_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,

  output logic           ld_req_valid_o,
  input  logic           ld_req_ready_i,
  output adl_load_req_t  ld_req_o,
  input  logic           ld_rsp_valid_i,
  input  adl_load_rsp_t  ld_rsp_i,

  output logic           st_req_valid_o,
  input  logic           st_req_ready_i,
  output adl_store_req_t st_req_o,

  output logic           ctrl_req_valid_o,
  input  logic           ctrl_req_ready_i,
  output adl_ctrl_req_t  ctrl_req_o,
  input  logic           ctrl_rsp_valid_i,
  input  adl_ctrl_rsp_t  ctrl_rsp_i,

  input  logic           abort_valid_i,
  output logic           abort_ready_o,
  input  adl_abort_t     abort_i,
  output logic           irq_o
);

  localparam int unsigned NumIds = 2 ** LoadIdWidth;

  // An access is presented once every earlier control op is answered, this core has accepted
  // at least after_loads loads and after_stores stores, and gap more cycles have passed.
  typedef struct {
    dw_t             dw;
    logic [7:0]      be;
    int unsigned     gap;
    int unsigned     epoch;
    longint unsigned after_loads;
    longint unsigned after_stores;
  } access_t;

  typedef struct {
    int              id;
    dw_t             dw;
    logic [7:0]      be;
    longint unsigned accepted;
    longint unsigned answered;
    bit              error;
    logic [63:0]     data;
  } load_record_t;

  typedef struct {
    dw_t             dw;
    logic [7:0]      be;
    logic [63:0]     data;
    longint unsigned accepted;
  } store_record_t;

  typedef struct {
    adl_ctrl_op_e op;
    logic [7:0]   code;
  } control_t;

  // knobs
  int unsigned irq_permille = 0;
  int unsigned abort_ready_permille = 1000;

  access_t  load_queue[$];
  access_t  store_queue[$];
  control_t ctrl_queue[$];
  int unsigned ctrl_enqueued = 0;
  int unsigned ctrl_done = 0;

  // presentation state
  bit              load_presented = 1'b0;
  bit              store_presented = 1'b0;
  bit              ctrl_presented = 1'b0;
  bit              ctrl_waiting = 1'b0;
  control_t        ctrl_current;
  longint unsigned ctrl_seq = 0;

  bit              outstanding[NumIds];
  longint unsigned accepted_at[NumIds];

  // statistics
  longint unsigned loads_accepted = 0;
  longint unsigned stores_accepted = 0;
  longint unsigned loads_answered = 0;
  longint unsigned load_errors = 0;
  int unsigned     last_latency = 0;
  int unsigned     min_latency = 0;
  int unsigned     max_latency = 0;
  longint unsigned first_load_cycle = 0;
  longint unsigned first_store_cycle = 0;
  longint unsigned first_ctrl_cycle = 0;
  longint unsigned ctrl_accepted_at = 0;
  int unsigned     last_ctrl_latency = 0;
  int unsigned     max_fence_latency = 0;
  longint unsigned same_cycle_pairs = 0;
  longint unsigned same_cycle_overlaps = 0;
  longint unsigned store_stall_cycles = 0;
  load_record_t    load_log[$];
  store_record_t   store_log[$];

  initial begin
    ld_req_valid_o = 1'b0;
    ld_req_o = '0;
    st_req_valid_o = 1'b0;
    st_req_o = '0;
    ctrl_req_valid_o = 1'b0;
    ctrl_req_o = '0;
    abort_ready_o = 1'b0;
    irq_o = 1'b0;
    /*verilator unroll_disable*/
    for (int id = 0; id < NumIds; id++) begin
      outstanding[id] = 1'b0;
      accepted_at[id] = 0;
    end
    void'($value$plusargs("irq_permille=%d", irq_permille));
  end

  // program interface
  function automatic void load(dw_t dw, logic [7:0] be = 8'hff, int unsigned gap = 0,
                               longint unsigned after_loads = 0, longint unsigned after_stores = 0);
    load_queue.push_back('{dw: dw, be: be, gap: gap, epoch: ctrl_enqueued, after_loads: after_loads,
                           after_stores: after_stores});
  endfunction

  function automatic void store(dw_t dw, logic [7:0] be = 8'hff, int unsigned gap = 0,
                                longint unsigned after_loads = 0, longint unsigned after_stores = 0);
    store_queue.push_back('{dw: dw, be: be, gap: gap, epoch: ctrl_enqueued, after_loads: after_loads,
                            after_stores: after_stores});
  endfunction

  function automatic bit released(access_t access);
    return access.epoch == ctrl_done && loads_accepted >= access.after_loads &&
           stores_accepted >= access.after_stores;
  endfunction

  function automatic void control(adl_ctrl_op_e op, logic [7:0] code = 8'h00);
    ctrl_queue.push_back('{op: op, code: code});
    ctrl_enqueued++;
  endfunction

  function automatic int unsigned outstanding_count();
    int unsigned count;
    count = 0;
    /*verilator unroll_disable*/
    for (int id = 0; id < NumIds; id++) if (outstanding[id]) count++;
    return count;
  endfunction

  function automatic bit all_accepted();
    return load_queue.size() == 0 && store_queue.size() == 0 && ctrl_queue.size() == 0 &&
           !load_presented && !store_presented && !ctrl_presented && !ctrl_waiting;
  endfunction

  function automatic bit idle();
    return all_accepted() && outstanding_count() == 0;
  endfunction

  function automatic longint unsigned oldest_load_age();
    longint unsigned age;
    age = 0;
    /*verilator unroll_disable*/
    for (int id = 0; id < NumIds; id++) begin
      if (outstanding[id] && cycle - accepted_at[id] > age) age = cycle - accepted_at[id];
    end
    return age;
  endfunction

  // a reset of the block drops every accepted request but not what is being presented
  function automatic void reset_state();
    /*verilator unroll_disable*/
    for (int id = 0; id < NumIds; id++) outstanding[id] = 1'b0;
    if (ctrl_waiting) begin
      ctrl_waiting = 1'b0;
      ctrl_done++;
    end
  endfunction

  function automatic int pick_id();
    int start;
    int id;
    start = int'(urange(0, NumIds - 1));
    /*verilator unroll_disable*/
    for (int step = 0; step < NumIds; step++) begin
      id = (start + step) % NumIds;
      if (!outstanding[id]) return id;
    end
    return -1;
  endfunction

  function automatic void check_ctrl_response();
    adl_ctrl_status_e expected;
    expected = (ctrl_current.op == CtrlFence) ? StatusOk : StatusError;
    if (ctrl_rsp_i.status != expected) begin
      fail($sformatf("control op %s answered %s, expected %s", ctrl_current.op.name(),
                     ctrl_rsp_i.status.name(), expected.name()));
    end
    if (ctrl_rsp_i.depth != '0) fail($sformatf("control op %s answered depth %0d outside a transaction",
                                               ctrl_current.op.name(), ctrl_rsp_i.depth));
    if (ctrl_rsp_i.cause != CauseNone || ctrl_rsp_i.code != '0) begin
      fail($sformatf("control op %s answered cause %s code %0d, expected none and 0", ctrl_current.op.name(),
                     ctrl_rsp_i.cause.name(), ctrl_rsp_i.code));
    end
  endfunction

  always @(posedge clk_i) begin
    int id;
    longint unsigned seq;
    logic [DwBits-1:0] data;
    bit accept_abort;
    bit toggle_irq;
    bit stored_now;
    if (rst_ni) begin
      // handshakes, store ahead of a load in the same cycle
      stored_now = st_req_valid_o && st_req_ready_i;
      if (st_req_valid_o && !st_req_ready_i) store_stall_cycles++;
      if (stored_now) begin
        seq = tb_model_pkg::take_seq();
        tb_model_pkg::dut_store(seq, st_req_o.addr, st_req_o.be, st_req_o.data);
        store_log.push_back('{dw: st_req_o.addr, be: st_req_o.be, data: st_req_o.data, accepted: cycle});
        if (first_store_cycle == 0) first_store_cycle = cycle;
        stores_accepted++;
        store_presented = 1'b0;
        st_req_valid_o <= 1'b0;
        progress++;
      end
      if (ld_req_valid_o && ld_req_ready_i) begin
        seq = tb_model_pkg::take_seq();
        id = int'(ld_req_o.id);
        tb_model_pkg::dut_load_accept(id, seq, ld_req_o.addr, ld_req_o.be);
        outstanding[id] = 1'b1;
        accepted_at[id] = cycle;
        if (stored_now && st_req_o.addr == ld_req_o.addr) begin
          same_cycle_pairs++;
          if ((st_req_o.be & ld_req_o.be) != '0) same_cycle_overlaps++;
        end
        if (first_load_cycle == 0) first_load_cycle = cycle;
        loads_accepted++;
        load_presented = 1'b0;
        ld_req_valid_o <= 1'b0;
        progress++;
      end
      if (ctrl_req_valid_o && ctrl_req_ready_i) begin
        ctrl_seq = tb_model_pkg::take_seq();
        ctrl_accepted_at = cycle;
        if (first_ctrl_cycle == 0) first_ctrl_cycle = cycle;
        ctrl_presented = 1'b0;
        ctrl_waiting = 1'b1;
        ctrl_req_valid_o <= 1'b0;
      end

      // responses
      if (ld_rsp_valid_i) begin
        id = int'(ld_rsp_i.id);
        if (!outstanding[id]) fail($sformatf("load response for id %0d, which is not outstanding", id));
        last_latency = int'(cycle - accepted_at[id]);
        if (loads_answered == 0 || last_latency < min_latency) min_latency = last_latency;
        if (last_latency > max_latency) max_latency = last_latency;
        load_log.push_back('{id: id, dw: tb_model_pkg::loads[id].dw, be: tb_model_pkg::loads[id].be,
                             accepted: accepted_at[id], answered: cycle, error: ld_rsp_i.error,
                             data: ld_rsp_i.data});
        tb_model_pkg::dut_load_response(id, ld_rsp_i.data, ld_rsp_i.error);
        if (ld_rsp_i.error) load_errors++;
        outstanding[id] = 1'b0;
        loads_answered++;
        progress++;
      end
      if (ctrl_rsp_valid_i) begin
        if (!ctrl_waiting) fail("control response without an accepted control op");
        check_ctrl_response();
        last_ctrl_latency = int'(cycle - ctrl_accepted_at);
        if (ctrl_current.op == CtrlFence) begin
          tb_model_pkg::dut_fence(ctrl_seq);
          if (last_ctrl_latency > max_fence_latency) max_fence_latency = last_ctrl_latency;
        end
        ctrl_waiting = 1'b0;
        ctrl_done++;
        progress++;
      end
      if (abort_valid_i) fail($sformatf("abort status raised (cause %s) with no transaction", abort_i.cause.name()));

      // next store
      if (!store_presented && store_queue.size() != 0 && released(store_queue[0])) begin
        if (store_queue[0].gap != 0) begin
          store_queue[0].gap--;
        end else begin
          st_req_o.addr <= store_queue[0].dw;
          st_req_o.be <= store_queue[0].be;
          data = tb_model_pkg::fresh_dw(store_queue[0].dw, store_queue[0].be);
          st_req_o.data <= data;
          st_req_valid_o <= 1'b1;
          store_presented = 1'b1;
          void'(store_queue.pop_front());
        end
      end

      // next load
      if (!load_presented && load_queue.size() != 0 && released(load_queue[0])) begin
        if (load_queue[0].gap != 0) begin
          load_queue[0].gap--;
        end else begin
          id = pick_id();
          if (id >= 0) begin
            ld_req_o.id <= LoadIdWidth'(id);
            ld_req_o.addr <= load_queue[0].dw;
            ld_req_o.be <= load_queue[0].be;
            ld_req_valid_o <= 1'b1;
            load_presented = 1'b1;
            void'(load_queue.pop_front());
          end
        end
      end

      // control op once everything older is accepted
      if (!ctrl_presented && !ctrl_waiting && ctrl_queue.size() != 0 && !load_presented &&
          !store_presented && (load_queue.size() == 0 || load_queue[0].epoch > ctrl_done) &&
          (store_queue.size() == 0 || store_queue[0].epoch > ctrl_done)) begin
        ctrl_current = ctrl_queue.pop_front();
        ctrl_req_o.op <= ctrl_current.op;
        ctrl_req_o.code <= ctrl_current.code;
        ctrl_req_valid_o <= 1'b1;
        ctrl_presented = 1'b1;
      end

      accept_abort = chance(abort_ready_permille);
      toggle_irq = irq_permille != 0 && chance(irq_permille);
      abort_ready_o <= accept_abort;
      if (toggle_irq) irq_o <= ~irq_o;
    end
  end

endmodule
