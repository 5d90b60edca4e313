// Case file runner

localparam int CaseReq = 0;
localparam int CaseStore = 1;
localparam int CaseDrop = 2;
localparam int CaseLoad = 3;
localparam int CaseSnoopDelay = 4;
localparam int CaseDataDelay = 5;
localparam int CaseMemLat = 6;
localparam int CaseQuiet = 7;
localparam int CaseExpState = 8;
localparam int CaseExpFilter = 9;
localparam int CaseExpValue = 10;
localparam int CaseExpMemory = 11;
localparam int CaseExpError = 12;
localparam int CaseRespDelay = 13;

class tb_case_step;
  int kind;
  int src_line;
  longint at;
  int agent;
  req_op_e op;
  int qos;
  line_t line;
  string line_name;
  logic [63:0] value;
  int amount;
  string state;
  int who[$];
endclass

line_t case_vlines[$];

// lines of slice 0 that share one filter set
function automatic void pick_set_lines(int count, output line_t lines[$]);
  line_t l;
  int set;
  lines.delete();
  set = SfSets - 5;
  for (longint k = 1; lines.size() < count; k++) begin
    l = line_t'((k << SetW) | set);
    if (home_slice(l) == 0) lines.push_back(l);
  end
endfunction

function automatic void split_words(string text, output string words[$]);
  /*verilator no_inline_task*/
  string w;
  byte c;
  words.delete();
  w = "";
  for (int i = 0; i < text.len(); i++) begin
    c = text.getc(i);
    if (c == "#") break;
    if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
      if (w.len() > 0) words.push_back(w);
      w = "";
    end else begin
      w = {w, string'(c)};
    end
  end
  if (w.len() > 0) words.push_back(w);
endfunction

// decimal or 0x-prefixed hexadecimal, up to 64 bits
function automatic bit parse_num(string text, output logic [63:0] value);
  /*verilator no_inline_task*/
  byte c;
  int base;
  int start;
  int digit;
  value = '0;
  if (text.len() == 0) return 0;
  base  = 10;
  start = 0;
  if (text.len() > 2 && text.substr(0, 1) == "0x") begin
    base  = 16;
    start = 2;
  end
  for (int i = start; i < text.len(); i++) begin
    c = text.getc(i);
    if (c >= "0" && c <= "9") digit = c - "0";
    else if (base == 16 && c >= "a" && c <= "f") digit = c - "a" + 10;
    else if (base == 16 && c >= "A" && c <= "F") digit = c - "A" + 10;
    else if (c == "_") continue;
    else return 0;
    value = value * base + digit;
  end
  return 1;
endfunction

function automatic bit parse_agent(string text, output int agent);
  logic [63:0] v;
  agent = -1;
  if (text == "io") begin
    agent = IoNode;
    return 1;
  end
  if (!parse_num(text, v) || v >= NumCaching) return 0;
  agent = int'(v);
  return 1;
endfunction

function automatic bit parse_line(string text, output line_t line);
  logic [63:0] v;
  int idx;
  string kind;
  line = '0;
  if (text.len() < 2 || !parse_num(text.substr(1, text.len() - 1), v) || v > 64) return 0;
  idx  = int'(v);
  kind = text.substr(0, 0);
  if (kind == "L" && idx < lines0.size()) line = lines0[idx];
  else if (kind == "K" && idx < lines1.size()) line = lines1[idx];
  else if (kind == "V" && idx < case_vlines.size()) line = case_vlines[idx];
  else return 0;
  return 1;
endfunction

function automatic bit parse_op(string text, output req_op_e op);
  req_op_e o;
  o = o.first();
  forever begin
    if (o.name() == {"Req", text}) begin
      op = o;
      return 1;
    end
    if (o == o.last()) break;
    o = o.next();
  end
  op = ReqReadShared;
  return 0;
endfunction

function automatic bit state_known(string text, bit filter);
  if (filter) return text inside {"I", "S", "E", "O"};
  return text inside {"I", "S", "E", "O", "M"};
endfunction

function automatic data_t case_data(logic [63:0] value);
  return {8{value}};
endfunction

// parse a whole file; returns 0 and reports on the first error
function automatic bit parse_case(string path, output tb_case_step steps[$], output string build);
  int fd;
  int n;
  string text;
  string w[$];
  string bad;
  tb_case_step st;
  logic [63:0] v;
  steps.delete();
  build = "";
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("case: cannot open %s", path));
    return 0;
  end
  n = 0;
  while ($fgets(text, fd) > 0) begin
    n++;
    split_words(text, w);
    if (w.size() == 0) continue;
    st = new();
    st.src_line = n;
    bad = "";
    if (w[0] == "build" && w.size() == 2) begin
      build = w[1];
      if (!(build inside {"small", "large"})) bad = "unknown build";
      continue;
    end else if (w[0] == "quiet" && w.size() == 1) begin
      st.kind = CaseQuiet;
    end else if (w[0] == "at" && w.size() >= 3) begin
      if (!parse_num(w[1], v)) bad = "bad cycle";
      st.at = longint'(v);
      if (w[2] inside {"snoopdelay", "respdelay", "datadelay"}) begin
        st.kind = (w[2] == "snoopdelay") ? CaseSnoopDelay :
            (w[2] == "respdelay") ? CaseRespDelay : CaseDataDelay;
        if (w.size() != 5 || !parse_agent(w[3], st.agent) || st.agent == IoNode ||
            !parse_num(w[4], v))
          bad = "expected: at <cycle> snoopdelay|respdelay|datadelay <agent> <cycles>";
        st.amount = int'(v);
      end else if (w[2] == "memlat") begin
        st.kind = CaseMemLat;
        if (w.size() != 4 || !parse_num(w[3], v)) bad = "expected: at <cycle> memlat <cycles>";
        st.amount = int'(v);
      end else begin
        if (w.size() < 5 || !parse_agent(w[2], st.agent)) bad = "bad agent";
        else if (!parse_line(w[4], st.line)) bad = $sformatf("unknown line %s", w[4]);
        st.line_name = (w.size() >= 5) ? w[4] : "";
        if (bad != "") begin
        end else if (w[3] == "store") begin
          st.kind = CaseStore;
          if (w.size() != 6 || !parse_num(w[5], st.value) || st.agent == IoNode)
            bad = "expected: at <cycle> <agent> store <line> <value>";
        end else if (w[3] == "drop" || w[3] == "load") begin
          st.kind = (w[3] == "drop") ? CaseDrop : CaseLoad;
          if (w.size() != 5 || st.agent == IoNode) bad = "drop and load take a caching agent";
        end else begin
          st.kind = CaseReq;
          st.qos  = 0;
          if (!parse_op(w[3], st.op)) bad = $sformatf("unknown request %s", w[3]);
          else if (w.size() == 7 && w[5] == "qos" && parse_num(w[6], v) && v < NumQos)
            st.qos = int'(v);
          else if (w.size() != 5) bad = "expected: at <cycle> <agent> <request> <line> [qos <q>]";
        end
      end
    end else if (w[0] == "expect" && w.size() >= 3) begin
      if (w[1] == "state") begin
        st.kind = CaseExpState;
        if (w.size() != 5 || !parse_agent(w[2], st.agent) || st.agent == IoNode ||
            !parse_line(w[3], st.line) || !state_known(w[4], 0))
          bad = "expected: expect state <agent> <line> <I|S|E|O|M>";
        else st.state = w[4];
        st.line_name = (w.size() > 3) ? w[3] : "";
      end else if (w[1] == "filter") begin
        st.kind = CaseExpFilter;
        if (w.size() < 4 || !parse_line(w[2], st.line) || !state_known(w[3], 1))
          bad = "expected: expect filter <line> <I|S|E|O> [<agent> ...]";
        else begin
          st.state = w[3];
          st.line_name = w[2];
          for (int i = 4; i < w.size(); i++) begin
            int a;
            if (!parse_agent(w[i], a) || a == IoNode) bad = $sformatf("bad agent %s", w[i]);
            st.who.push_back(a);
          end
          if (st.state inside {"E", "O"} && st.who.size() == 0) bad = "E and O name an owner";
        end
      end else if (w[1] == "value" || w[1] == "memory") begin
        st.kind = (w[1] == "value") ? CaseExpValue : CaseExpMemory;
        if (w.size() != 4 || !parse_line(w[2], st.line) || !parse_num(w[3], st.value))
          bad = "expected: expect value|memory <line> <value>";
        st.line_name = w[2];
      end else if (w[1] == "error") begin
        st.kind = CaseExpError;
        if (w.size() != 4 || !parse_num(w[2], v)) bad = "expected: expect error <code> <count>";
        st.amount = int'(v);
        if (bad == "" && !parse_num(w[3], v)) bad = "bad count";
        st.at = longint'(v);
      end else bad = "unknown expectation";
    end else begin
      bad = "unknown directive";
    end
    if (bad != "") begin
      fail($sformatf("case: %s line %0d: %s", path, n, bad));
      $fclose(fd);
      return 0;
    end
    steps.push_back(st);
  end
  $fclose(fd);
  note($sformatf("case: %s, %0d directives", path, steps.size()));
  return 1;
endfunction

task automatic case_stimulus(tb_case_step st);
  case (st.kind)
    CaseReq: begin
      if (st.agent == IoNode) void'(env.io.issue(st.op, st.line, qos_t'(st.qos)));
      else void'(env.ag[st.agent].issue(st.op, st.line, qos_t'(st.qos)));
      note($sformatf("case: %s %s from %s", st.op.name(), st.line_name,
                     st.agent == IoNode ? "io" : $sformatf("%0d", st.agent)));
    end
    CaseStore: begin
      if (!env.ag[st.agent].cache.exists(st.line) ||
          !(env.ag[st.agent].cache[st.line].st inside {CsE, CsM}))
        fail($sformatf("case line %0d: agent %0d cannot store to %s", st.src_line, st.agent,
                       st.line_name));
      else begin
        env.ag[st.agent].cache[st.line].data = case_data(st.value);
        env.ag[st.agent].cache[st.line].st = CsM;
        env.ag[st.agent].cache[st.line].dirty = 1'b1;
        env.ag[st.agent].cache[st.line].poison = 1'b0;
        env.shadow[st.line] = case_data(st.value);
      end
    end
    CaseDrop: begin
      if (!env.ag[st.agent].cache.exists(st.line) ||
          !(env.ag[st.agent].cache[st.line].st inside {CsS, CsE}))
        fail($sformatf("case line %0d: agent %0d holds no clean copy of %s to drop", st.src_line,
                       st.agent, st.line_name));
      else env.ag[st.agent].cache.delete(st.line);
    end
    CaseLoad: env.ag[st.agent].load(st.line);
    CaseSnoopDelay: env.ag[st.agent].snp_delay = st.amount;
    CaseRespDelay: env.ag[st.agent].resp_delay = st.amount;
    CaseDataDelay: env.ag[st.agent].wdata_delay = st.amount;
    CaseMemLat: begin
      env.cfg.mem_fixed = 1;
      env.cfg.mem_lat = st.amount;
      env.cfg.b_lat = st.amount;
    end
    default: ;
  endcase
endtask

function automatic string cstate_letter(cstate_e st);
  case (st)
    CsI: return "I";
    CsS: return "S";
    CsE: return "E";
    CsO: return "O";
    default: return "M";
  endcase
endfunction

task automatic case_check(tb_case_step st);
  sf_hit_t hit;
  bit [NumCaching-1:0] m;
  bit [NumCaching-1:0] want;
  bit coarse;
  bit [CoarseW-1:0] groups;
  string have;
  logic [31:0] v;
  case (st.kind)
    CaseExpState: begin
      have = env.ag[st.agent].cache.exists(st.line) ?
          cstate_letter(env.ag[st.agent].cache[st.line].st) : "I";
      if (have != st.state)
        fail($sformatf("case line %0d: agent %0d holds %s in %s, expected %s", st.src_line,
                       st.agent, st.line_name, have, st.state));
      else note($sformatf("case: agent %0d holds %s in %s", st.agent, st.line_name, have));
    end
    CaseExpFilter: begin
      hit = sf_lookup(home_slice(st.line), st.line);
      if (st.state == "I") begin
        if (hit.found)
          fail($sformatf("case line %0d: filter holds %s in %s, expected I", st.src_line,
                         st.line_name, hit.entry.state.name()));
        return;
      end
      if (!hit.found) begin
        fail($sformatf("case line %0d: filter has no entry for %s", st.src_line, st.line_name));
        return;
      end
      if (hit.entry.state.name() != {"Sf", st.state})
        fail($sformatf("case line %0d: filter holds %s in %s, expected %s", st.src_line,
                       st.line_name, hit.entry.state.name(), st.state));
      m = entry_holders(hit.entry, coarse, groups);
      want = '0;
      foreach (st.who[i]) begin
        if (i == 0 && st.state inside {"E", "O"}) begin
          if (int'(hit.entry.owner) != st.who[i])
            fail($sformatf("case line %0d: filter owner of %s is %0d, expected %0d",
                           st.src_line, st.line_name, hit.entry.owner, st.who[i]));
        end else want[st.who[i]] = 1'b1;
      end
      if (coarse ? ((want & ~m) != '0) : (m != want))
        fail($sformatf("case line %0d: filter sharers of %s are %0h, expected %0h", st.src_line,
                       st.line_name, m, want));
      else note($sformatf("case: filter holds %s in %s", st.line_name, st.state));
    end
    CaseExpValue: begin
      if (env.shadow_of(st.line) != case_data(st.value))
        fail($sformatf("case line %0d: latest value of %s is not 0x%0h", st.src_line,
                       st.line_name, st.value));
      else note($sformatf("case: latest value of %s is 0x%0h", st.line_name, st.value));
    end
    CaseExpMemory: begin
      if (env.mem_of(st.line) != case_data(st.value))
        fail($sformatf("case line %0d: memory of %s holds 0x%0h, expected 0x%0h", st.src_line,
                       st.line_name, env.mem_of(st.line)[63:0], st.value));
      else note($sformatf("case: memory of %s holds 0x%0h", st.line_name, st.value));
    end
    CaseExpError: begin
      apb_read(0, 'h40 + 4 * st.amount, v);
      if (int'(v[15:0]) != int'(st.at))
        fail($sformatf("case line %0d: error counter %0d reads %0d, expected %0d", st.src_line,
                       st.amount, v[15:0], st.at));
      else note($sformatf("case: error counter %0d reads %0d", st.amount, v[15:0]));
    end
    default: ;
  endcase
endtask

task automatic test_case(string path);
  tb_case_step steps[$];
  tb_case_step segment[$];
  tb_case_step checks[$];
  tb_case_step st;
  string build;
  longint t0;
  int j;
  pick_set_lines(64, case_vlines);
  if (!parse_case(path, steps, build)) return;
  if (build != "" && build != BuildName) begin
    fail($sformatf("case: %s belongs to the %s build", path, build));
    return;
  end

  // run each stretch between quiet points in time order
  steps.push_back(null);
  foreach (steps[i]) begin
    st = steps[i];
    if (st != null && st.kind inside {[CaseExpState:CaseExpError]}) begin
      checks.push_back(st);
      continue;
    end
    if (st != null && st.kind != CaseQuiet) begin
      j = segment.size();
      while (j > 0 && segment[j-1].at > st.at) j--;
      segment.insert(j, st);
      continue;
    end
    t0 = cycle;
    foreach (segment[k]) begin
      while (cycle - t0 < segment[k].at) @(posedge clk);
      case_stimulus(segment[k]);
    end
    segment.delete();
    wait_quiet(20000);
  end

  // drain fully, then the file's expectations
  wait_cycles(20);
  foreach (checks[i]) case_check(checks[i]);
endtask
