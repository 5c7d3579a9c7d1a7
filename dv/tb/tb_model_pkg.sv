package tb_model_pkg;
  import adl_pkg::*;
  import tb_pkg::*;

  localparam int unsigned NumLoadIds = 2 ** LoadIdWidth;

  // A store of the core is pending from acceptance until its data is seen leaving the
  // cache (snoop data, write-back) or a FENCE answers. Only then is it placed in the
  // coherence order of its bytes.
  typedef struct {
    longint unsigned seq;
    logic [7:0]      value;
    bit              uncertain;
  } pending_store_t;

  typedef struct {
    logic [7:0]  value;
    int unsigned version;
    bit          pending;
  } candidate_t;

  typedef struct {
    bit              valid;
    longint unsigned seq;
    dw_t             dw;
    logic [7:0]      be;
    bit              may_error;
    longint unsigned accepted;
  } load_t;

  // golden memory in coherence order
  logic [7:0]      golden_value[addr_t];
  int unsigned     golden_version[addr_t];
  longint unsigned golden_source[addr_t];
  pending_store_t  pending[addr_t][$];
  int unsigned     fresh_count[addr_t];

  // outstanding loads of the core and the values each may still return
  load_t      loads[NumLoadIds];
  candidate_t candidates[NumLoadIds][DwBytes][$];

  int              error_window[line_t];
  bit              store_lines[line_t];
  longint unsigned next_seq = 1;

  // counters
  longint unsigned loads_checked = 0;
  longint unsigned load_errors = 0;
  longint unsigned lines_observed = 0;
  longint unsigned stores_placed = 0;

  function automatic longint unsigned take_seq();
    next_seq++;
    return next_seq - 1;
  endfunction

  function automatic logic [7:0] initial_byte(addr_t address);
    logic [63:0] hash;
    hash = 64'(address) * 64'h9e37_79b9_7f4a_7c15;
    return hash[47:40] ^ hash[23:16];
  endfunction

  // Loops over load ids, bytes and lanes stay rolled throughout the testbench, because
  // the simulator inlines these functions at every call and unrolled copies make the build slow.
  function automatic line_data_t initial_line(line_t line);
    line_data_t data;
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) data[8*b+:8] = initial_byte(line_address(line) + addr_t'(b));
    return data;
  endfunction

  function automatic logic [7:0] golden(addr_t address);
    if (golden_value.exists(address)) return golden_value[address];
    return initial_byte(address);
  endfunction

  function automatic int unsigned version(addr_t address);
    if (golden_version.exists(address)) return golden_version[address];
    return 0;
  endfunction

  function automatic longint unsigned source(addr_t address);
    if (golden_source.exists(address)) return golden_source[address];
    return 0;
  endfunction

  function automatic void set_golden(addr_t address, logic [7:0] value, longint unsigned store_seq);
    golden_value[address] = value;
    golden_version[address] = version(address) + 1;
    golden_source[address] = store_seq;
  endfunction

  // candidate tracking
  function automatic bit covers(int id, addr_t address);
    return loads[id].valid && dw_of(address) == loads[id].dw && loads[id].be[address[2:0]];
  endfunction

  function automatic void add_candidate(int id, int lane, logic [7:0] value, int unsigned ver, bit is_pending);
    foreach (candidates[id][lane][c]) begin
      if (candidates[id][lane][c].value == value && candidates[id][lane][c].pending == is_pending) return;
    end
    candidates[id][lane].push_back('{value: value, version: ver, pending: is_pending});
  endfunction

  // The view of a load is its newest older store still pending, else the golden value.
  // A golden value written by a younger store of the core is never a legal result.
  function automatic void add_view(int id, int lane);
    addr_t address;
    int last;
    address = dw_address(loads[id].dw) + addr_t'(lane);
    last = -1;
    if (pending.exists(address)) begin
      foreach (pending[address][i]) begin
        if (pending[address][i].seq < loads[id].seq) last = i;
      end
    end
    if (last >= 0) begin
      add_candidate(id, lane, pending[address][last].value, 0, 1'b1);
      if (!pending[address][last].uncertain) return;
    end
    if (source(address) == 0 || source(address) < loads[id].seq) begin
      add_candidate(id, lane, golden(address), version(address), 1'b0);
    end
  endfunction

  function automatic void refresh(addr_t address);
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      if (covers(id, address)) add_view(id, int'(address[2:0]));
    end
  endfunction

  function automatic bit is_live(addr_t address, logic [7:0] value);
    if (value == golden(address)) return 1'b1;
    if (pending.exists(address)) begin
      foreach (pending[address][i]) if (pending[address][i].value == value) return 1'b1;
    end
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      if (covers(id, address)) begin
        foreach (candidates[id][address[2:0]][c]) begin
          if (candidates[id][address[2:0]][c].value == value) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Every write picks a byte value that no reader can still legally return, so a value
  // read back names exactly one write.
  function automatic logic [7:0] fresh_byte(addr_t address);
    int unsigned count;
    logic [7:0] value;
    count = fresh_count.exists(address) ? fresh_count[address] : 0;
    value = initial_byte(address);
    /*verilator unroll_disable*/
    for (int tries = 0; tries < 512; tries++) begin
      count++;
      value = initial_byte(address) + 8'(count);
      if (!is_live(address, value)) break;
    end
    fresh_count[address] = count;
    return value;
  endfunction

  function automatic logic [DwBits-1:0] fresh_dw(dw_t dw, logic [7:0] be);
    logic [DwBits-1:0] data;
    data = rng64();
    /*verilator unroll_disable*/
    for (int lane = 0; lane < DwBytes; lane++) begin
      if (be[lane]) data[8*lane+:8] = fresh_byte(dw_address(dw) + addr_t'(lane));
    end
    return data;
  endfunction

  // core side
  function automatic void dut_store(longint unsigned seq, dw_t dw, logic [7:0] be, logic [DwBits-1:0] data);
    addr_t address;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < DwBytes; lane++) begin
      if (be[lane]) begin
        address = dw_address(dw) + addr_t'(lane);
        pending[address].push_back('{seq: seq, value: data[8*lane+:8], uncertain: 1'b0});
      end
    end
    store_lines[line_of_dw(dw)] = 1'b1;
  endfunction

  function automatic void dut_load_accept(int id, longint unsigned seq, dw_t dw, logic [7:0] be);
    line_t line;
    if (loads[id].valid) fail($sformatf("load id %0d accepted while still outstanding", id));
    line = line_of_dw(dw);
    loads[id] = '{valid: 1'b1, seq: seq, dw: dw, be: be, may_error: 1'b0, accepted: cycle};
    if (error_window.exists(line) && error_window[line] > 0) loads[id].may_error = 1'b1;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < DwBytes; lane++) begin
      candidates[id][lane].delete();
      if (be[lane]) add_view(id, lane);
    end
  endfunction

  function automatic string legal_list(int id, int lane);
    string text;
    text = "";
    foreach (candidates[id][lane][c]) begin
      text = {text, $sformatf(" %02h", candidates[id][lane][c].value)};
    end
    return text;
  endfunction

  // per-location order: loads of one byte never go back in coherence order
  function automatic void order_loads(int id, addr_t address, candidate_t seen);
    int lane;
    int unsigned now_version;
    lane = int'(address[2:0]);
    now_version = version(address);
    /*verilator unroll_disable*/
    for (int other = 0; other < NumLoadIds; other++) begin
      if (other == id || !covers(other, address)) continue;
      for (int c = candidates[other][lane].size() - 1; c >= 0; c--) begin
        if (candidates[other][lane][c].pending) continue;
        if (!seen.pending) begin
          if (loads[other].seq > loads[id].seq && candidates[other][lane][c].version < seen.version)
            candidates[other][lane].delete(c);
          else if (loads[other].seq < loads[id].seq && candidates[other][lane][c].version > seen.version)
            candidates[other][lane].delete(c);
        end else if (loads[other].seq > loads[id].seq && candidates[other][lane][c].version <= now_version) begin
          candidates[other][lane].delete(c);
        end
      end
    end
  endfunction

  function automatic void dut_load_response(int id, logic [DwBits-1:0] data, logic error);
    addr_t address;
    int match;
    if (!loads[id].valid) fail($sformatf("load response for id %0d, which is not outstanding", id));
    if (error) begin
      if (!loads[id].may_error) begin
        fail($sformatf("load id %0d at 0x%h answered with error, but no fill error reached its line",
                       id, dw_address(loads[id].dw)));
      end
      load_errors++;
    end else begin
      /*verilator unroll_disable*/
      for (int lane = 0; lane < DwBytes; lane++) begin
        if (!loads[id].be[lane]) continue;
        address = dw_address(loads[id].dw) + addr_t'(lane);
        match = -1;
        foreach (candidates[id][lane][c]) begin
          if (candidates[id][lane][c].value == data[8*lane+:8]) begin
            if (match < 0 || !candidates[id][lane][c].pending) match = c;
          end
        end
        if (match < 0) begin
          fail($sformatf("load id %0d at 0x%h lane %0d returned %02h, legal:%s",
                         id, dw_address(loads[id].dw), lane, data[8*lane+:8], legal_list(id, lane)));
        end
        order_loads(id, address, candidates[id][lane][match]);
      end
    end
    loads[id].valid = 1'b0;
    for (int lane = 0; lane < DwBytes; lane++) candidates[id][lane].delete();
    loads_checked++;
  endfunction

  function automatic int outstanding_loads();
    int count;
    count = 0;
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) if (loads[id].valid) count++;
    return count;
  endfunction

  // FENCE answered: every older store is in the cache in M, so it is ordered now
  function automatic void dut_fence(longint unsigned fence_seq);
    int last;
    foreach (pending[address]) begin
      last = -1;
      foreach (pending[address][i]) begin
        if (pending[address][i].seq < fence_seq && !pending[address][i].uncertain) last = i;
      end
      for (int i = 0; i <= last; i++) begin
        set_golden(address, pending[address][0].value, pending[address][0].seq);
        void'(pending[address].pop_front());
        stores_placed++;
      end
      if (last >= 0) refresh(address);
    end
  endfunction

  // Data leaving the core (snoop data, write-back). Each byte is the golden value or one of
  // the pending stores, and a matched store places it and every older one in order.
  function automatic void dut_data_out(line_t line, line_data_t data, string what);
    addr_t address;
    logic [7:0] value;
    int index;
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) begin
      address = line_address(line) + addr_t'(b);
      value = data[8*b+:8];
      index = -1;
      if (pending.exists(address)) begin
        for (int i = pending[address].size() - 1; i >= 0; i--) begin
          if (pending[address][i].value == value) begin
            index = i;
            break;
          end
        end
      end
      if (index >= 0) begin
        for (int i = 0; i <= index; i++) begin
          set_golden(address, pending[address][0].value, pending[address][0].seq);
          void'(pending[address].pop_front());
          stores_placed++;
        end
        refresh(address);
      end else if (value != golden(address)) begin
        fail($sformatf("%s of line 0x%h byte %0d carried %02h, expected %02h or a pending store",
                       what, line, b, value, golden(address)));
      end
    end
    lines_observed++;
  endfunction

  // A fill error may drop the stores waiting on it, so a store of that line accepted up to
  // its COMP_ACK may never become visible.
  function automatic void mark_uncertain(line_t line);
    addr_t address;
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) begin
      address = line_address(line) + addr_t'(b);
      if (!pending.exists(address)) continue;
      foreach (pending[address][i]) pending[address][i].uncertain = 1'b1;
      refresh(address);
    end
  endfunction

  function automatic void fill_error_sent(line_t line);
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      if (loads[id].valid && line_of_dw(loads[id].dw) == line) loads[id].may_error = 1'b1;
    end
    error_window[line] = (error_window.exists(line) ? error_window[line] : 0) + 1;
    mark_uncertain(line);
  endfunction

  function automatic void fill_error_acked(line_t line);
    mark_uncertain(line);
    if (error_window.exists(line) && error_window[line] > 0) error_window[line]--;
  endfunction

  // peers and the home node
  function automatic void peer_write(addr_t address, logic [7:0] value);
    set_golden(address, value, 0);
    refresh(address);
  endfunction

  function automatic void peer_read(int agent, addr_t address, logic [7:0] value);
    if (value != golden(address)) begin
      fail($sformatf("peer %0d read %02h at 0x%h, expected %02h", agent, value, address, golden(address)));
    end
  endfunction

  function automatic void check_line(line_t line, line_data_t data, string what);
    addr_t address;
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) begin
      address = line_address(line) + addr_t'(b);
      if (data[8*b+:8] != golden(address)) begin
        fail($sformatf("%s: line 0x%h byte %0d is %02h, expected %02h", what, line, b, data[8*b+:8],
                       golden(address)));
      end
    end
  endfunction

  function automatic int pending_count(addr_t address);
    if (!pending.exists(address)) return 0;
    return pending[address].size();
  endfunction

  function automatic int first_difference(line_t line, line_data_t data);
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) begin
      if (data[8*b+:8] != golden(line_address(line) + addr_t'(b))) return b;
    end
    return -1;
  endfunction

  // reset: the core loses its dirty lines, so the home node copy becomes the golden one
  function automatic void adopt_line(line_t line, line_data_t data);
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) set_golden(line_address(line) + addr_t'(b), data[8*b+:8], 0);
  endfunction

  function automatic void model_reset();
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      loads[id].valid = 1'b0;
      for (int lane = 0; lane < DwBytes; lane++) candidates[id][lane].delete();
    end
    pending.delete();
    error_window.delete();
  endfunction

  function automatic int certain_pending(output string first);
    int count;
    count = 0;
    first = "";
    foreach (pending[address]) begin
      foreach (pending[address][i]) begin
        if (pending[address][i].uncertain) continue;
        if (count == 0) first = $sformatf("0x%h value %02h", address, pending[address][i].value);
        count++;
      end
    end
    return count;
  endfunction

endpackage
