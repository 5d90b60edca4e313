// I/O write, stream and atomic tests

localparam int LsI = 0;
localparam int LsS = 1;
localparam int LsE = 2;
localparam int LsM = 3;
localparam int LsO = 4;
localparam int LsDropped = 5;

function automatic string ls_name(int st);
  case (st)
    LsI: return "I";
    LsS: return "S";
    LsE: return "E clean";
    LsM: return "E dirty";
    LsO: return "O dirty";
    default: return "E dropped";
  endcase
endfunction

function automatic sf_state_e ls_dir(int st);
  case (st)
    LsI: return SfI;
    LsS: return SfS;
    LsO: return SfO;
    default: return SfE;
  endcase
endfunction

// lines of one slice in sets of their own, away from the lines of the other tests
function automatic void pick_io_lines(int slice, int count, output line_t lines[$],
                                      input int skip = 0);
  line_t all[$];
  pick_lines(slice, count + skip, 'h4000 + slice * 'h800, all);
  lines = all[skip:$];
endfunction

task automatic io_wait(int seq, int limit = 5000);
  int n;
  n = 0;
  while (!env.io.op_done(
      seq
  ) && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (!env.io.op_done(seq)) fail($sformatf("I/O operation %0d did not finish", seq));
endtask

task automatic io_wait_all(int seqs[$], int limit = 20000);
  int n;
  bit all;
  n = 0;
  do begin
    all = 1;
    foreach (seqs[i]) if (!env.io.op_done(seqs[i])) all = 0;
    if (!all) @(posedge clk);
    n++;
  end while (!all && n < limit);
  if (!all) begin
    fail($sformatf("%0d I/O operations did not finish", seqs.size()));
    env.report_pending();
  end
endtask

// read a line with ReadOnce from the I/O agent
task automatic io_read(line_t line, output data_t data);
  int txn;
  int n;
  env.io.last_read.delete(line);
  txn = env.io.issue(ReqReadOnce, line);
  n   = 0;
  while (!env.io.last_read.exists(
      line
  ) && n < 3000) begin
    @(posedge clk);
    n++;
  end
  if (!env.io.last_read.exists(line)) begin
    fail($sformatf("ReadOnce of %s did not finish", hex_line(line)));
    data = '0;
  end else data = env.io.last_read[line];
endtask

task automatic expect_line(line_t line, data_t want, string what);
  data_t got;
  io_read(line, got);
  if (got != want) begin
    fail($sformatf("%s: line %s reads back wrong", what, hex_line(line)));
    for (int w = 0; w < 8; w++)
    if (got[w*64+:64] != want[w*64+:64])
      note($sformatf("  word %0d: 0x%016h, expected 0x%016h", w, got[w*64+:64], want[w*64+:64]));
  end
endtask

task automatic expect_no_holder(line_t line, string what);
  for (int a = 0; a < NumCaching; a++)
    if (env.ag[a].cache.exists(line))
      fail($sformatf(
           "%s: agent %0d still holds %s in %s",
           what,
           a,
           hex_line(
               line
           ),
           env.ag[a].cache[line].st.name()
           ));
endtask

// bring lines into directory states with agents 1 (owner) and 2 (sharer), in parallel
task automatic make_states(line_t lines[$], int sts[$]);
  foreach (lines[i])
    case (sts[i])
      LsS, LsE, LsDropped: void'(env.ag[1].issue(ReqReadShared, lines[i]));
      LsM, LsO: void'(env.ag[1].issue(ReqReadUnique, lines[i]));
      default: ;
    endcase
  wait_quiet(5000);
  foreach (lines[i]) begin
    if (sts[i] inside {LsM, LsO}) store_line(1, lines[i]);
    if (sts[i] == LsDropped) drop(1, lines[i]);
    if (sts[i] inside {LsS, LsO}) void'(env.ag[2].issue(ReqReadShared, lines[i]));
  end
  wait_quiet(5000);
  foreach (lines[i]) if (sts[i] == LsS) void'(env.ag[1].issue(ReqEvict, lines[i]));
  wait_quiet(5000);
  foreach (lines[i])
    if (env.ref_model.get_dir(lines[i]).st != ls_dir(sts[i]))
      fail($sformatf(
           "setup: %s is %s, wanted %s",
           hex_line(
               lines[i]
           ),
           env.ref_model.get_dir(
               lines[i]
           ).st.name(),
           ls_name(
               sts[i]
           )
           ));
endtask

// give a line a known value, held dirty by an agent or written back to memory
task automatic set_line(int agent, line_t line, data_t data, bit to_memory);
  request(agent, ReqReadUnique, line);
  if (!env.ag[agent].cache.exists(line)) begin
    fail($sformatf("set_line: agent %0d did not get %s", agent, hex_line(line)));
    return;
  end
  env.ag[agent].cache[line].data = data;
  env.ag[agent].cache[line].st = CsM;
  env.ag[agent].cache[line].dirty = 1'b1;
  env.ag[agent].cache[line].poison = 1'b0;
  env.shadow[line] = data;
  if (to_memory) request(agent, ReqWriteBack, line);
endtask

function automatic be_t be_pattern(int k);
  case (k % 6)
    0: return be_t'(1);
    1: return be_t'(64'hff00);
    2: return {16{4'h5}};
    3: return be_t'(1) << 63;
    4: return {$urandom, $urandom};
    default: return ~be_t'(1);
  endcase
endfunction

function automatic data_t put_operand(data_t line, int offset, bit size64, logic [63:0] value);
  data_t d;
  d = line;
  for (int b = 0; b < (size64 ? 8 : 4); b++) d[(offset+b)*8+:8] = value[b*8+:8];
  return d;
endfunction

function automatic logic [63:0] get_operand(data_t line, int offset, bit size64);
  logic [63:0] v;
  v = '0;
  for (int b = 0; b < (size64 ? 8 : 4); b++) v[b*8+:8] = line[(offset+b)*8+:8];
  return v;
endfunction

task automatic need_io_row(int op, int st);
  if (env.ref_model.cov_io_rows[op-int'(ReqWriteFull)][st] == 0)
    fail($sformatf("row %s on %s was never reached", req_op_e'(op), sf_state_e'(st)));
endtask

// print a figure that has no target in the requirements
task automatic report_figure(string what, real value, string unit = "");
  $display("measure: %s = %0.1f%s [make test: %s top %s]", what, value, unit, BuildName, test_name);
endtask

// ------------------------------------------------------------------

task automatic test_io_write_rows();
  int sts[$];
  line_t l0[$];
  line_t l1[$];
  line_t ls[$];
  data_t base[$];
  data_t wd[$];
  be_t be[$];
  int seqs[$];
  req_op_e op;
  sts = '{LsI, LsS, LsE, LsM, LsO, LsDropped};
  pick_io_lines(0, 6, l0);
  pick_io_lines(1, 6, l1);
  for (int pass = 0; pass < 2; pass++) begin
    op = pass == 0 ? ReqWriteFull : ReqWritePartial;
    ls.delete();
    foreach (sts[k]) ls.push_back(((k + pass) % 2) ? l1[k] : l0[k]);
    note($sformatf("io_write_rows: %s on I, S, E clean, E dirty, O and E dropped", op.name()));
    make_states(ls, sts);
    base.delete();
    wd.delete();
    be.delete();
    seqs.delete();
    foreach (ls[k]) begin
      base.push_back(env.shadow_of(ls[k]));
      wd.push_back(random_data());
      be.push_back(op == ReqWriteFull ? '1 : be_pattern(k));
      seqs.push_back(env.io.write(op, ls[k], wd[k], be[k], k % 4));
    end
    io_wait_all(seqs);
    wait_quiet(5000);
    foreach (ls[k]) begin
      expect_no_holder(ls[k], $sformatf("%s on %s", op.name(), ls_name(sts[k])));
      expect_line(ls[k], merge_bytes(base[k], wd[k], be[k]), $sformatf(
                  "%s on %s", op.name(), ls_name(sts[k])));
    end
  end
  for (int st = 0; st < 4; st++) begin
    need_io_row(ReqWriteFull, st);
    need_io_row(ReqWritePartial, st);
  end
  if (env.ref_model.cov_recall[0] == 0) fail("no clean line was recalled for a partial write");
  if (env.ref_model.cov_recall[1] == 0) fail("no dirty line was recalled for a partial write");
  if (env.ref_model.cov_io_nodata == 0) fail("no dropped owner answered a partial write");
endtask

task automatic test_dr3_partial_wbb();
  line_t ls[$];
  data_t wd;
  data_t wd2;
  data_t held;
  be_t be;
  be_t be2;
  int seq;
  int reads;
  longint t_comp;
  pick_io_lines(0, 4, ls);
  env.cfg.b_lat = 300;

  note("dr3_partial_wbb: read after a partial write to an uncached line waits for B");
  wd  = random_data();
  be  = be_pattern(2);
  seq = env.io.write(ReqWritePartial, ls[0], wd, be, 0);
  io_wait(seq);
  t_comp = cycle;
  request(0, ReqReadShared, ls[0]);
  if (!env.mem[0].b_at.exists(ls[0]) || env.mem[0].b_at[ls[0]] <= t_comp)
    fail("B of the partial write came before the read was sent");
  if (!env.mem[0].ar_at.exists(ls[0]) || env.mem[0].ar_at[ls[0]] <= env.mem[0].b_at[ls[0]])
    fail("the read did not wait for B of the partial write");
  else
    note($sformatf(
         "dr3_partial_wbb: Comp at %0d, B at %0d, AR at %0d",
         t_comp,
         env.mem[0].b_at[ls[0]],
         env.mem[0].ar_at[ls[0]]
         ));
  if (env.ag[0].cache.exists(
          ls[0]
      ) && env.ag[0].cache[ls[0]].data != merge_bytes(
          init_data(ls[0]), wd, be
      ))
    fail("read after the partial write returned the wrong line");
  request(0, ReqEvict, ls[0]);

  note("dr3_partial_wbb: partial write merged over a recalled dirty line, read from the buffer");
  request(1, ReqReadUnique, ls[1]);
  store_line(1, ls[1]);
  held = env.ag[1].cache[ls[1]].data;
  wd = random_data();
  be = be_pattern(1);
  reads = env.mem[0].ar_count.exists(ls[1]) ? env.mem[0].ar_count[ls[1]] : 0;
  seq = env.io.write(ReqWritePartial, ls[1], wd, be, 1);
  io_wait(seq);
  request(2, ReqReadShared, ls[1]);
  if (env.mem[0].ar_count[ls[1]] != reads)
    fail("read after a merged full-line write went to memory instead of the buffer");
  if (!env.ag[2].cache.exists(ls[1]) || env.ag[2].cache[ls[1]].data != merge_bytes(held, wd, be))
    fail("read after the merged write returned the wrong line");
  if (env.ref_model.cov_recall[1] == 0) fail("the owner's line was not recalled dirty");

  note("dr3_partial_wbb: full write then read from the buffer");
  wd  = random_data();
  seq = env.io.write(ReqWriteFull, ls[2], wd, '1, 2);
  io_wait(seq);
  request(3, ReqReadShared, ls[2]);
  if (env.mem[0].ar_count.exists(ls[2]))
    fail("read after a full write went to memory instead of the buffer");
  if (!env.ag[3].cache.exists(ls[2]) || env.ag[3].cache[ls[2]].data != wd)
    fail("read after the full write returned the wrong line");

  note("dr3_partial_wbb: full then partial write to one line, read waits for the partial B");
  wd  = random_data();
  wd2 = random_data();
  be2 = be_pattern(3);
  void'(env.io.write(ReqWriteFull, ls[3], wd, '1, 3));
  seq = env.io.write(ReqWritePartial, ls[3], wd2, be2, 3);
  io_wait(seq);
  t_comp = cycle;
  request(4, ReqReadShared, ls[3]);
  if (!env.mem[0].ar_at.exists(ls[3]) || env.mem[0].ar_at[ls[3]] <= env.mem[0].b_at[ls[3]])
    fail("the read did not wait for B of the newest, partial write");
  if (!env.ag[4].cache.exists(ls[3]) || env.ag[4].cache[ls[3]].data != merge_bytes(wd, wd2, be2))
    fail("read after full and partial writes returned the wrong line");
  env.cfg.b_lat = 80;
endtask

// every operation and size on lines in I, S, E, O and E dropped
task automatic test_atomic_rows();
  int sts[$];
  line_t l0[$];
  line_t l1[$];
  line_t ls[$];
  data_t base[$];
  int seqs[$];
  int offs[$];
  logic [63:0] vals[$];
  logic [63:0] cmps[$];
  logic [63:0] old;
  atomic_op_e aop;
  bit size64;
  data_t want;
  sts = '{LsI, LsS, LsE, LsM, LsO, LsDropped};
  pick_io_lines(0, 6, l0);
  pick_io_lines(1, 6, l1);
  for (int r = 0; r < 14; r++) begin
    aop = atomic_op_e'(r / 2);
    size64 = r % 2;
    note($sformatf(
         "atomic_rows: %s, %0d bits, on I, S, E clean, E dirty, O and E dropped",
         aop.name(),
         size64 ? 64 : 32
         ));
    ls.delete();
    foreach (sts[k]) ls.push_back(((k + r) % 2) ? l1[k] : l0[k]);
    make_states(ls, sts);
    base.delete();
    seqs.delete();
    offs.delete();
    vals.delete();
    cmps.delete();
    foreach (ls[k]) begin
      base.push_back(env.shadow_of(ls[k]));
      offs.push_back($urandom_range(size64 ? 7 : 15, 0) * (size64 ? 8 : 4));
      vals.push_back({$urandom, $urandom});
      cmps.push_back((k % 2) ? get_operand(base[k], offs[k], size64) : {$urandom, $urandom});
      seqs.push_back(env.io.atomic(ls[k], aop, size64, offs[k], vals[k], cmps[k]));
    end
    io_wait_all(seqs);
    wait_quiet(5000);
    foreach (ls[k]) begin
      expect_no_holder(ls[k], "atomic");
      if (!env.io.result.exists(seqs[k]) || env.io.result[seqs[k]] != base[k])
        fail($sformatf("%s on %s: CompData is not the old line", aop.name(), ls_name(sts[k])));
      want = put_operand(
          base[k],
          offs[k],
          size64,
          atomic_result(
              aop,
              size64,
              get_operand(
                  base[k], offs[k], size64
              ),
              vals[k],
              get_operand(
                  put_operand('0, offs[k] ^ 32, size64, cmps[k]), offs[k] ^ 32, size64))
      );
      expect_line(ls[k], want, $sformatf(
                  "%s/%0d on %s", aop.name(), size64 ? 64 : 32, ls_name(sts[k])));
    end
  end
  for (int st = 0; st < 4; st++) need_io_row(ReqAtomic, st);
endtask

typedef struct {
  atomic_op_e aop;
  bit size64;
  int offset;
  logic [63:0] old;
  logic [63:0] value;
  logic [63:0] compare;
  logic [63:0] expect_new;
  string what;
} atomic_vec_t;

task automatic test_atomic_corner();
  atomic_vec_t v[$];
  line_t ls[$];
  data_t base[$];
  int seqs[$];
  data_t want;
  logic [63:0] old;
  v = '{
      '{AtoAdd, 0, 0, 64'hffff_ffff, 1, 0, 0, "add 32 wraps, upper half untouched"},
      '{AtoAdd, 1, 8, '1, 2, 0, 1, "add 64 wraps"},
      '{AtoAdd, 0, 4, 64'h7fff_ffff, 1, 0, 64'h8000_0000, "add 32 in the upper half"},
      '{
          AtoAdd,
          1,
          16,
          64'h0000_0000_ffff_ffff,
          1,
          0,
          64'h0000_0001_0000_0000,
          "add 64 carries across 32 bits"
      },
      '{AtoSmin, 0, 16, 64'h7fff_ffff, 64'h8000_0000, 0, 64'h8000_0000, "smin 32 at the boundary"},
      '{AtoSmax, 0, 20, 64'h8000_0000, 64'h7fff_ffff, 0, 64'h7fff_ffff, "smax 32 at the boundary"},
      '{AtoUmin, 0, 24, 64'h7fff_ffff, 64'h8000_0000, 0, 64'h7fff_ffff, "umin 32 at the boundary"},
      '{AtoUmax, 0, 28, 64'h7fff_ffff, 64'h8000_0000, 0, 64'h8000_0000, "umax 32 at the boundary"},
      '{AtoSmin, 1, 32, 1, '1, 0, '1, "smin 64 with -1"},
      '{AtoSmax, 1, 40, 64'h8000_0000_0000_0000, 0, 0, 0, "smax 64 with the most negative"},
      '{
          AtoUmin,
          1,
          48,
          64'hffff_ffff_0000_0000,
          64'h0000_0000_ffff_ffff,
          0,
          64'h0000_0000_ffff_ffff,
          "umin 64"
      },
      '{
          AtoUmax,
          1,
          56,
          64'hffff_ffff_0000_0000,
          64'h0000_0000_ffff_ffff,
          0,
          64'hffff_ffff_0000_0000,
          "umax 64 keeps old"
      },
      '{AtoSmin, 0, 4, 64'h8000_0000, 64'h8000_0000, 0, 64'h8000_0000, "smin 32 equal operands"},
      '{AtoUmax, 1, 0, 64'h1234, 64'h1234, 0, 64'h1234, "umax 64 equal operands"},
      '{AtoSmin, 0, 4, 1, 64'hffff_ffff, 0, 64'hffff_ffff, "smin 32 in the upper half, -1 < 1"},
      '{AtoSmax, 0, 0, 64'hffff_fffe, 64'hffff_ffff, 0, 64'hffff_ffff, "smax 32, -1 > -2"},
      '{
          AtoUmin,
          0,
          36,
          64'hffff_fffe,
          64'hffff_ffff,
          0,
          64'hffff_fffe,
          "umin 32 in the upper half"
      },
      '{AtoCas, 0, 8, 64'hdead_beef, 64'h1234_5678, 64'hdead_beef, 64'h1234_5678, "cas 32 match"},
      '{
          AtoCas,
          0,
          12,
          64'hdead_beef,
          64'h1234_5678,
          64'hdead_beee,
          64'hdead_beef,
          "cas 32 mismatch"
      },
      '{
          AtoCas,
          1,
          40,
          64'h0123_4567_89ab_cdef,
          64'hfedc_ba98_7654_3210,
          64'h0123_4567_89ab_cdef,
          64'hfedc_ba98_7654_3210,
          "cas 64 match, compare in the lower half"
      },
      '{
          AtoCas,
          1,
          0,
          64'h0123_4567_89ab_cdef,
          5,
          64'h0123_4567_89ab_cdee,
          64'h0123_4567_89ab_cdef,
          "cas 64 mismatch in the lowest byte"
      },
      '{
          AtoCas,
          1,
          24,
          64'h0000_0001_0000_0000,
          5,
          0,
          64'h0000_0001_0000_0000,
          "cas 64 mismatch in the upper word"
      },
      '{AtoSwap, 0, 60, 64'haaaa_5555, 64'h0bad_f00d, 0, 64'h0bad_f00d, "swap 32 at the line end"},
      '{
          AtoSwap,
          1,
          32,
          64'h1111_2222_3333_4444,
          64'h5555_6666_7777_8888,
          0,
          64'h5555_6666_7777_8888,
          "swap 64"
      }
  };
  pick_io_lines(0, v.size(), ls);

  // even vectors from memory, odd ones recalled from a dirty owner
  note($sformatf("atomic_corner: %0d vectors, half from memory and half recalled", v.size()));
  foreach (v[i]) void'(env.ag[1+i%2].issue(ReqReadUnique, ls[i]));
  wait_quiet(5000);
  foreach (v[i]) begin
    base.push_back(
        put_operand(
        init_data(ls[i]) ^ {8{64'h0f0f_0f0f_0f0f_0f0f}}, v[i].offset, v[i].size64, v[i].old));
    env.ag[1+i%2].cache[ls[i]].data = base[i];
    env.ag[1+i%2].cache[ls[i]].st = CsM;
    env.ag[1+i%2].cache[ls[i]].dirty = 1'b1;
    env.shadow[ls[i]] = base[i];
    if (i % 2 == 0) void'(env.ag[1].issue(ReqWriteBack, ls[i]));
  end
  wait_quiet(5000);
  foreach (v[i])
    seqs.push_back(env.io.atomic(ls[i], v[i].aop, v[i].size64, v[i].offset, v[i].value, v[i].compare
                   ));
  io_wait_all(seqs);
  wait_quiet(5000);
  foreach (v[i]) begin
    old = env.io.old_operand(seqs[i], v[i].offset, v[i].size64);
    if (old != v[i].old)
      fail($sformatf("%s: returned old value 0x%0h, expected 0x%0h", v[i].what, old, v[i].old));
    want = put_operand(base[i], v[i].offset, v[i].size64, v[i].expect_new);
    expect_line(ls[i], want, v[i].what);
  end
endtask

task automatic test_dr1_atomic_operand();
  line_t ls[$];
  data_t base;
  int seq;
  logic [63:0] old;
  pick_io_lines(0, 4, ls);

  note("dr1_atomic_operand: add 3 to 5 in memory, operand before the memory line");
  base = put_operand(init_data(ls[0]), 0, 1, 5);
  set_line(1, ls[0], base, 1);
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 300;
  seq = env.io.atomic(ls[0], AtoAdd, 1, 0, 3);
  io_wait(seq);
  env.cfg.mem_lat = 80;
  check_add(seq, ls[0], base, 0, 1, 5, 8);

  note("dr1_atomic_operand: add 3 to 5 in memory, operand after the memory line");
  base = put_operand(init_data(ls[1]), 0, 1, 5);
  set_line(1, ls[1], base, 1);
  env.cfg.mem_lat = 2;
  env.cfg.wdata_extra = 200;
  seq = env.io.atomic(ls[1], AtoAdd, 1, 0, 3);
  io_wait(seq);
  env.cfg.wdata_extra = 0;
  env.cfg.mem_fixed   = 0;
  check_add(seq, ls[1], base, 0, 1, 5, 8);

  note("dr1_atomic_operand: add 3 to 5 recalled from a dirty owner, operand first");
  base = put_operand(init_data(ls[2]), 36, 0, 5);
  set_line(2, ls[2], base, 0);
  env.cfg.snp_rsp_extra = 200;
  seq = env.io.atomic(ls[2], AtoAdd, 0, 36, 3);
  io_wait(seq);
  env.cfg.snp_rsp_extra = 0;
  check_add(seq, ls[2], base, 36, 0, 5, 8);

  note("dr1_atomic_operand: swap and compare-and-swap never read their own operand");
  base = put_operand(init_data(ls[3]), 8, 1, 64'h5);
  set_line(3, ls[3], base, 0);
  env.cfg.snp_rsp_extra = 200;
  seq = env.io.atomic(ls[3], AtoCas, 1, 8, 64'h3, 64'h3);
  io_wait(seq);
  env.cfg.snp_rsp_extra = 0;
  check_add(seq, ls[3], base, 8, 1, 5, 5);
endtask

task automatic check_add(int seq, line_t line, data_t base, int offset, bit size64,
                         logic [63:0] old_want, logic [63:0] new_want);
  logic [63:0] old;
  old = env.io.old_operand(seq, offset, size64);
  wait_quiet(5000);
  if (old != old_want)
    fail($sformatf("atomic on %s returned %0d, expected %0d", hex_line(line), old, old_want));
  expect_line(line, put_operand(base, offset, size64, new_want), "atomic result");
endtask

task automatic test_atomic_owned();
  line_t ls[$];
  data_t base;
  int seq;
  int stale;
  pick_io_lines(1, 4, ls);

  note("atomic_owned: Atomic on O, the owner's WriteBack crosses its SnpCleanInv");
  request(1, ReqReadUnique, ls[0]);
  store_line(1, ls[0]);
  request(2, ReqReadShared, ls[0]);
  base  = env.shadow_of(ls[0]);
  stale = env.ref_model.cov_wb_stale;
  seq   = env.io.atomic(ls[0], AtoAdd, 1, 16, 64'h100);
  wait_cycles(1);
  void'(env.ag[1].issue(ReqWriteBack, ls[0]));
  io_wait(seq);
  wait_quiet(5000);
  if (env.ref_model.cov_wb_stale == stale) fail("the WriteBack did not cross the Atomic");
  if (env.io.result[seq] != base) fail("Atomic on O did not return the owner's line");
  expect_no_holder(ls[0], "Atomic on O");
  expect_line(ls[0], put_operand(base, 16, 1, get_operand(base, 16, 1) + 64'h100), "Atomic on O");

  note("atomic_owned: WriteBack from the O owner first, then the Atomic reads the buffer");
  env.cfg.b_lat = 300;
  request(1, ReqReadUnique, ls[1]);
  store_line(1, ls[1]);
  request(2, ReqReadShared, ls[1]);
  base = env.shadow_of(ls[1]);
  void'(env.ag[1].issue(ReqWriteBack, ls[1]));
  wait_cycles(1);
  seq = env.io.atomic(ls[1], AtoUmax, 0, 8, 64'hffff_ffff);
  io_wait(seq);
  wait_quiet(5000);
  env.cfg.b_lat = 80;
  if (env.io.result[seq] != base) fail("Atomic after the WriteBack did not see its line");
  expect_line(ls[1], put_operand(base, 8, 0, 64'hffff_ffff), "Atomic after WriteBack");

  note("atomic_owned: Atomic on a dirty E line, the WriteBack crosses");
  request(3, ReqReadUnique, ls[2]);
  store_line(3, ls[2]);
  base  = env.shadow_of(ls[2]);
  stale = env.ref_model.cov_wb_stale;
  seq   = env.io.atomic(ls[2], AtoSwap, 0, 60, 64'h1234_5678);
  wait_cycles(1);
  void'(env.ag[3].issue(ReqWriteBack, ls[2]));
  io_wait(seq);
  wait_quiet(5000);
  if (env.ref_model.cov_wb_stale == stale) fail("the WriteBack did not cross the Atomic");
  expect_line(ls[2], put_operand(base, 60, 0, 64'h1234_5678), "Atomic on E");

  note("atomic_owned: Atomic on O with a clean owner");
  request(1, ReqReadShared, ls[3]);
  request(2, ReqReadShared, ls[3]);
  request(4, ReqReadShared, ls[3]);
  base = env.shadow_of(ls[3]);
  seq  = env.io.atomic(ls[3], AtoSmin, 1, 0, '1);
  io_wait(seq);
  wait_quiet(5000);
  expect_no_holder(ls[3], "Atomic on clean O");
  expect_line(ls[3], put_operand(base, 0, 1, '1), "Atomic on clean O");
  need_io_row(ReqAtomic, SfO);
  need_io_row(ReqAtomic, SfE);
endtask

task automatic test_atomic_rresp();
  line_t ls[$];
  int seq;
  int seqs[$];
  int writes;
  logic [31:0] v;
  pick_io_lines(0, 12, ls);
  apb_write(0, 'h30, 0);

  note("atomic_rresp: Atomic on an uncached line whose memory read fails");
  writes = env.mem[0].writes;
  env.mem[0].err_lines[ls[0]] = 1;
  seq = env.io.atomic(ls[0], AtoAdd, 1, 0, 1, 0, 1);
  io_wait(seq);
  wait_quiet(5000);
  env.mem[0].err_lines.delete(ls[0]);
  if (!env.io.result_err[seq]) fail("CompData of the failed Atomic has no error flag");
  else if (env.io.result[seq] != env.mem[0].err_data[ls[0]])
    fail("CompData of the failed Atomic does not carry the data that R returned");
  if (env.mem[0].writes != writes) fail("the failed Atomic wrote memory");
  expect_line(ls[0], init_data(ls[0]), "line after the failed Atomic");
  expect_err_count(3, 1);
  apb_read(0, 'h30, v);
  if (v[3:0] != 3 || !v[31]) fail($sformatf("error log holds code %0d", v[3:0]));

  note("atomic_rresp: Atomic on a shared line whose memory read fails");
  request(1, ReqReadShared, ls[1]);
  request(2, ReqReadShared, ls[1]);
  request(1, ReqEvict, ls[1]);
  writes = env.mem[0].writes;
  env.mem[0].err_lines[ls[1]] = 1;
  seq = env.io.atomic(ls[1], AtoSwap, 0, 4, 7, 0, 1);
  io_wait(seq);
  wait_quiet(5000);
  env.mem[0].err_lines.delete(ls[1]);
  if (!env.io.result_err[seq]) fail("CompData of the failed Atomic has no error flag");
  if (env.mem[0].writes != writes) fail("the failed Atomic wrote memory");
  expect_no_holder(ls[1], "failed Atomic on S");
  expect_line(ls[1], init_data(ls[1]), "line after the failed Atomic");

  // the operand entries of the failed atomics were freed
  note("atomic_rresp: ten Atomics after the failures");
  for (int i = 2; i < 12; i++) seqs.push_back(env.io.atomic(ls[i], AtoAdd, 0, 0, i));
  io_wait_all(seqs);
  if (env.ref_model.cov_atomic_err < 2) fail("failed Atomics were not seen by the model");
endtask

// ------------------------------------------------------------------
// Streams
// ------------------------------------------------------------------

task automatic test_io_stream();
  line_t l0[$];
  line_t l1[$];
  int seqs[$];
  int n;
  pick_io_lines(0, 24, l0);
  pick_io_lines(1, 16, l1);

  // slow lines: held E by agent 1 with late snoop responses
  note("io_stream: four streams over both slices, slow and fast lines mixed");
  for (int i = 0; i < 24; i += 3) void'(env.ag[1].issue(ReqReadShared, l0[i]));
  for (int i = 0; i < 16; i += 4) void'(env.ag[2].issue(ReqReadShared, l1[i]));
  wait_quiet(5000);
  env.cfg.snp_rsp_extra = 60;

  // stream 0 and 3 in slice 0, stream 1 in slice 1, stream 2 across both
  for (int i = 0; i < 12; i++) begin
    seqs.push_back(
        env.io.write(
        i % 2 ? ReqWritePartial : ReqWriteFull, l0[i], random_data(), i % 2 ? be_pattern(i) : '1, 0
        ));
    seqs.push_back(env.io.write(
                   i % 3 ? ReqWriteFull : ReqWritePartial,
                   l0[12+i],
                   random_data(),
                   i % 3 ? '1 : be_pattern(
                       i
                   ),
                   3
                   ));
  end
  for (int i = 0; i < 8; i++)
    seqs.push_back(env.io.write(ReqWritePartial, l1[i], random_data(), be_pattern(i), 1));
  for (int i = 0; i < 8; i++)
    seqs.push_back(env.io.write(ReqWriteFull, (i % 2) ? l1[8+i] : l0[i], random_data(), '1, 2));

  // a second round over the same lines, so that a line sees two writes of a stream
  for (int i = 0; i < 6; i++)
    seqs.push_back(env.io.write(ReqWritePartial, l0[i], random_data(), be_pattern(i + 1), 0));
  io_wait_all(seqs, 40000);
  env.cfg.snp_rsp_extra = 0;
  wait_quiet(5000);
  n = env.ref_model.cov_overtake;
  note($sformatf(
       "io_stream: %0d writes, %0d commits overtook an earlier write of another stream",
       seqs.size(),
       n
       ));
  if (n == 0) fail("no stream overtook another");
  if (env.io.writes_done != seqs.size()) fail("not every write completed");
endtask

// writes of streams retried while reads hold every tracker
task automatic test_io_stream_retry();
  line_t ls[$];
  int seqs[$];
  int per_agent;
  int retried;
  pick_io_lines(0, 24, ls);
  note("io_stream_retry: eight agents hold the trackers of slice 0, three streams write into it");
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 300;
  per_agent = (NumTrk * 2) / 8 + 1;
  for (int a = 0; a < 8; a++) begin
    env.ag[a].enabled = 1;
    env.ag[a].stream = 1;
    env.ag[a].drop_fills = 1;
    env.ag[a].stream_slice = 0;
    env.ag[a].stream_max = per_agent;
  end
  check_swmr_on = 0;
  wait_cycles(400);
  foreach (ls[i])
    seqs.push_back(env.io.write(
                   i % 2 ? ReqWritePartial : ReqWriteFull,
                   ls[i],
                   random_data(),
                   i % 2 ? be_pattern(
                       i
                   ) : '1,
                   i % 3
                   ));
  wait_cycles(2000);
  env.stop_traffic();
  io_wait_all(seqs, 40000);
  wait_quiet(20000);
  check_swmr_on = 1;
  retried = env.io.retried;
  note($sformatf(
       "io_stream_retry: %0d writes, %0d RetryAck to the I/O agent, %0d in all",
       seqs.size(),
       retried,
       env.ref_model.retries
       ));
  if (retried == 0) fail("no write of a stream was retried");
  if (env.io.writes_done != seqs.size()) fail("not every write completed");
endtask

// in flight: snooped by the home and not yet committed
function automatic int max_in_flight(tb_txn ts[$], output real rate);
  longint ev[$];
  int level;
  int best;
  longint first;
  longint last;
  first = -1;
  last  = -1;
  foreach (ts[i]) begin
    if (ts[i].t_snoop < 0 || ts[i].t_done < 0) continue;
    ev.push_back(ts[i].t_snoop * 2 + 1);
    ev.push_back(ts[i].t_done * 2);
    if (first < 0 || ts[i].t_req < first) first = ts[i].t_req;
    if (ts[i].t_done > last) last = ts[i].t_done;
  end
  ev.sort();
  level = 0;
  best  = 0;
  foreach (ev[i]) begin
    level += ev[i] % 2 ? 1 : -1;
    if (level > best) best = level;
  end
  rate = (last > first) ? 1000.0 * real'(ts.size()) / real'(last - first) : 0.0;
  return best;
endfunction

task automatic test_io_stream_rate();
  line_t ls[$];
  int seqs[$];
  tb_txn ts[$];
  real rate;
  int best;
  longint t0;
  pick_io_lines(0, 32, ls);
  note(
      "io_stream_rate: 32 full writes of one stream to lines held E, each snoop answered 150 cycles late");
  foreach (ls[i]) void'(env.ag[1+i%4].issue(ReqReadShared, ls[i]));
  wait_quiet(5000);
  env.cfg.snp_delay = 150;
  t0 = cycle;
  foreach (ls[i]) seqs.push_back(env.io.write(ReqWriteFull, ls[i], random_data(), '1, 5));
  io_wait_all(seqs, 40000);
  env.cfg.snp_delay = 0;
  foreach (env.ref_model.io_txns[i])
    if (int'(env.ref_model.io_txns[i].req.stream) == 5) ts.push_back(env.ref_model.io_txns[i]);
  best = max_in_flight(ts, rate);
  note($sformatf("io_stream_rate: %0d writes in %0d cycles", ts.size(), cycle - t0));
  report_figure("write rate of one stream, 150-cycle snoop answers", rate,
                " writes per 1000 cycles");
  measure("writes of one stream snooped and not yet committed at once", real'(best), 8, 1);
endtask

// a caching agent that sees write N+1 of a stream must also see write N
line_t order_later[$];
line_t order_earlier[$];
data_t order_later_val[$];
data_t order_earlier_val[$];
int order_seen;
int order_live;
bit order_running;
bit order_streaming;

task automatic poll_read(int agent, line_t line, output data_t data, output bit ok);
  int n;
  ok   = 0;
  data = '0;
  if (env.ag[agent].issue(ReqReadShared, line) < 0) return;
  n = 0;
  while (env.ag[agent].busy(
      line
  ) && n < 5000) begin
    @(posedge clk);
    n++;
  end
  if (!env.ag[agent].cache.exists(line) || env.ag[agent].cache[line].poison) return;
  data = env.ag[agent].cache[line].data;
  ok   = 1;
  drop(agent, line);
endtask

task automatic poll_loop(int agent, int first = 0, int last = -1);
  int k;
  data_t got;
  bit ok;
  if (last < 0) last = order_later.size() - 1;
  while (order_running) begin
    k = $urandom_range(last, first);
    poll_read(agent, order_later[k], got, ok);
    if (!ok || got != order_later_val[k]) continue;
    poll_read(agent, order_earlier[k], got, ok);
    if (!ok) continue;
    order_seen++;
    if (order_streaming) order_live++;
    if (got != order_earlier_val[k])
      fail($sformatf(
           "agent %0d sees a later write of a stream at %s and not the earlier one at %s",
           agent,
           hex_line(
               order_later[k]
           ),
           hex_line(
               order_earlier[k]
           )
           ));
  end
endtask

task automatic test_io_stream_order();
  line_t ls[$];
  line_t lx0[$];
  line_t lx1[$];
  line_t ly[$];
  data_t vals[$];
  data_t yvals[$];
  int seqs[$];
  pick_io_lines(0, 16, ls);
  pick_io_lines(0, 2, lx0, 16);
  pick_io_lines(1, 2, lx1);
  ly = '{lx0[0], lx1[0], lx0[1], lx1[1]};

  // even writes slow (line held E, late snoop answers), odd writes to uncached lines
  note("io_stream_order: 16 writes of one stream in one slice and 4 across slices, six pollers");
  for (int i = 0; i < 16; i += 2) void'(env.ag[1].issue(ReqReadShared, ls[i]));
  void'(env.ag[1].issue(ReqReadShared, ly[0]));
  wait_quiet(5000);
  foreach (ls[i]) vals.push_back(random_data());
  foreach (ly[i]) yvals.push_back(random_data());
  order_later.delete();
  order_earlier.delete();
  order_later_val.delete();
  order_earlier_val.delete();
  for (int i = 0; i < 15; i++) begin
    order_later.push_back(ls[i+1]);
    order_earlier.push_back(ls[i]);
    order_later_val.push_back(vals[i+1]);
    order_earlier_val.push_back(vals[i]);
  end
  for (int i = 0; i < 3; i++) begin
    order_later.push_back(ly[i+1]);
    order_earlier.push_back(ly[i]);
    order_later_val.push_back(yvals[i+1]);
    order_earlier_val.push_back(yvals[i]);
  end
  order_seen = 0;
  order_live = 0;
  order_running = 1;
  order_streaming = 1;
  env.cfg.snp_rsp_extra = 120;
  foreach (ls[i]) seqs.push_back(env.io.write(ReqWriteFull, ls[i], vals[i], '1, 7));
  foreach (ly[i]) seqs.push_back(env.io.write(ReqWriteFull, ly[i], yvals[i], '1, 8));
  fork
    poll_loop(2);
    poll_loop(3);
    poll_loop(4);
    poll_loop(5);

    // Keep two pollers on the cross-slice pairs. A poller on the slow stream
    // can wait behind a held write for its whole run and see nothing.
    poll_loop(6, 15, 17);
    poll_loop(7, 15, 17);
    begin
      io_wait_all(seqs, 40000);
      order_streaming = 0;
      wait_cycles(200);
      order_running = 0;
    end
  join
  env.cfg.snp_rsp_extra = 0;
  wait_quiet(5000);
  note($sformatf(
       "io_stream_order: %0d reads saw a later write and then checked the earlier one, %0d of them while the stream ran",
       order_seen,
       order_live
       ));
  if (order_live == 0) fail("no poller saw a later write while the stream ran");
endtask

// ------------------------------------------------------------------
// Traffic, reset and owed messages
// ------------------------------------------------------------------

task automatic io_traffic_knobs();
  env.cfg.io_write_pct = 6;
  env.cfg.io_atomic_pct = 4;
  env.cfg.io_streams = 4;
  env.cfg.cache_io_pct = 10;
  env.cfg.max_out = 6;
endtask

task automatic test_random_mix_io();
  int agents;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  note($sformatf(
       "random_mix_io: %0d agents and the I/O agent with writes and atomics over 6 lines", agents));
  env.cfg.jitter  = 3;
  env.cfg.qos_mix = 4;
  env.cfg.ro_pct  = 3;
  io_traffic_knobs();
  start_traffic(agents, 6, 8);
  for (int i = 0; i < 8; i++) begin
    wait_cycles(2000);
    check_filter_covers(1);
    note($sformatf(
         "random_mix_io: %0d transactions completed, %0d writes and %0d atomics",
         completed,
         env.io.writes_done,
         env.io.atomics_done
         ));
  end
  if (env.io.writes_done == 0 || env.io.atomics_done == 0) fail("no write or atomic completed");
endtask

task automatic test_backpressure_io();
  int agents;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  note("backpressure_io: credits withheld and AXI ready low, with writes and atomics");
  env.cfg.credit_bp = 1;
  env.cfg.ar_ready_pct = 30;
  env.cfg.aw_ready_pct = 30;
  env.cfg.w_ready_pct = 30;
  env.cfg.r_stall_pct = 40;
  env.cfg.qos_mix = 4;
  env.cfg.ro_pct = 3;
  io_traffic_knobs();
  start_traffic(agents, 8, 10);
  for (int i = 0; i < 6; i++) begin
    wait_cycles(2500);
    note($sformatf(
         "backpressure_io: %0d transactions completed, %0d writes and %0d atomics",
         completed,
         env.io.writes_done,
         env.io.atomics_done
         ));
  end
  env.cfg.credit_bp = 0;
  if (env.io.writes_done == 0 || env.io.atomics_done == 0) fail("no write or atomic completed");
endtask

task automatic test_reset_mid_io();
  line_t ls[$];
  data_t wd;
  int seq;
  int aseq;
  int n;
  pick_io_lines(0, 2, ls);
  note("reset_mid_io: writes and atomics in flight, then reset");
  io_traffic_knobs();
  env.cfg.io_write_pct  = 20;
  env.cfg.io_atomic_pct = 20;
  start_traffic((NumCaching > 16) ? 16 : NumCaching, 6, 10);
  wait_cycles(2500);
  if (env.io.reqs.size() == 0) fail("no I/O request in flight at the reset");
  note($sformatf("reset_mid_io: %0d I/O requests in flight", env.io.reqs.size()));
  rst_n <= 1'b0;
  wait_cycles(1);
  for (int i = 0; i < 5; i++) begin
    @(posedge clk);
    if (snp_valid != 0 || rspo_valid != 0 || dato_valid != 0 || ar_valid != 0 || aw_valid != 0 ||
        w_valid != 0)
      fail("home sends during reset");
  end
  env = new();
  rst_n <= 1'b1;

  // a write and an atomic queued so that they go out with the first credits
  wd = random_data();
  seq = env.io.write(ReqWriteFull, ls[0], wd, '1, 0);
  aseq = env.io.atomic(ls[1], AtoAdd, 1, 8, 64'h10);
  n = 0;
  while (env.credits[0][ChReq] == 0 && n < SfSets) begin
    @(posedge clk);
    n++;
  end
  wait_ready(SfSets);
  io_wait(seq);
  io_wait(aseq);
  wait_quiet(5000);
  expect_line(ls[0], wd, "first write after reset");
  expect_line(ls[1], put_operand(
              init_data(ls[1]), 8, 1, get_operand(init_data(ls[1]), 8, 1) + 64'h10),
              "first atomic after reset");
  io_traffic_knobs();
  start_traffic((NumCaching > 16) ? 16 : NumCaching, 6, 10);
  wait_cycles(3000);
endtask

task automatic test_dr5_writes();
  line_t ls[$];
  int seqs[$];
  pick_io_lines(0, 16, ls);

  note("dr5_writes: late WriteData of full and partial writes, then traffic on the lines");
  request(1, ReqReadShared, ls[0]);
  env.cfg.wdata_extra = 150;
  seqs.push_back(env.io.write(ReqWriteFull, ls[0], random_data(), '1, 0));
  seqs.push_back(env.io.write(ReqWritePartial, ls[1], random_data(), be_pattern(2), 1));
  seqs.push_back(env.io.atomic(ls[2], AtoAdd, 1, 0, 9));
  wait_cycles(20);
  env.cfg.wdata_extra = 0;
  void'(env.ag[2].issue(ReqReadShared, ls[0]));
  void'(env.ag[3].issue(ReqReadUnique, ls[1]));
  void'(env.ag[4].issue(ReqReadShared, ls[2]));
  for (int i = 0; i < 8; i++) void'(env.ag[4+i%4].issue(ReqReadShared, ls[4+i]));
  io_wait_all(seqs);
  wait_quiet(5000);

  note("dr5_writes: late snoop answers of partial writes and atomics, then traffic on the lines");
  seqs.delete();
  request(1, ReqReadUnique, ls[12]);
  store_line(1, ls[12]);
  request(2, ReqReadShared, ls[12]);
  request(3, ReqReadUnique, ls[13]);
  store_line(3, ls[13]);
  request(5, ReqReadShared, ls[14]);
  env.cfg.snp_rsp_extra = 150;
  seqs.push_back(env.io.write(ReqWritePartial, ls[12], random_data(), be_pattern(4), 2));
  seqs.push_back(env.io.atomic(ls[13], AtoSmax, 0, 12, 64'h7fff_0000));
  seqs.push_back(env.io.write(ReqWriteFull, ls[14], random_data(), '1, 3));
  wait_cycles(40);
  env.cfg.snp_rsp_extra = 0;
  void'(env.ag[0].issue(ReqReadUnique, ls[12]));
  void'(env.ag[6].issue(ReqReadShared, ls[13]));
  void'(env.ag[7].issue(ReqReadShared, ls[14]));
  for (int i = 0; i < 8; i++) void'(env.ag[i%4].issue(ReqReadShared, ls[4+i]));
  io_wait_all(seqs);
  wait_quiet(5000);
endtask

// ------------------------------------------------------------------

task automatic run_io_test(string name);
  case (name)
    "io_write_rows": test_io_write_rows();
    "dr3_partial_wbb": test_dr3_partial_wbb();
    "atomic_rows": test_atomic_rows();
    "atomic_corner": test_atomic_corner();
    "dr1_atomic_operand": test_dr1_atomic_operand();
    "atomic_owned": test_atomic_owned();
    "atomic_rresp": test_atomic_rresp();
    "io_stream": test_io_stream();
    "io_stream_rate": test_io_stream_rate();
    "io_stream_retry": test_io_stream_retry();
    "io_stream_order": test_io_stream_order();
    "random_mix_io": test_random_mix_io();
    "backpressure_io": test_backpressure_io();
    "reset_mid_io": test_reset_mid_io();
    "dr5_writes": test_dr5_writes();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
