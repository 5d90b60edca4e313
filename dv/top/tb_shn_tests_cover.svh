// Top-level tests for cover points

// the bin must have gained hits since the count was taken
task automatic need_bin(string point, int unsigned start_count);
  if (bin_count(point) <= start_count) fail($sformatf("cover point %s was not reached", point));
  else note($sformatf("check: cover point %s reached", point));
endtask

function automatic int unsigned bin_count(string point);
  return cover_count.exists(point) ? cover_count[point] : 0;
endfunction

// An owner recorded in O can only request its line after losing it, which breaks agent rule 5.
// The test drops a clean O copy to stand for that loss, so memory stays current.
task automatic lose_owned_line(int owner, int sharer, line_t line);
  request(owner, ReqReadShared, line);
  request(sharer, ReqReadShared, line);
  void'(expect_state(owner, line, CsO));
  if (env.ag[owner].cache.exists(line) && env.ag[owner].cache[line].dirty)
    fail($sformatf("agent %0d holds %s dirty", owner, hex_line(line)));
  drop(owner, line);
endtask

task automatic test_owner_rerequest();
  line_t ls[$];
  int unsigned base;
  pick_lines(0, 8, 'h2000, ls);
  apb_write(0, 'h30, 0);

  // ReadUnique and CleanUnique from an owner that dropped its E line
  note("owner_rerequest: ReadUnique from an owner that dropped E");
  base = bin_count("owner.ReadUnique.E");
  request(0, ReqReadShared, ls[0]);
  drop(0, ls[0]);
  request(0, ReqReadUnique, ls[0]);
  void'(expect_state(0, ls[0], CsE));
  need_bin("owner.ReadUnique.E", base);

  note("owner_rerequest: CleanUnique from an owner that dropped E");
  base = bin_count("owner.CleanUnique.E");
  drop(0, ls[0]);
  request(0, ReqCleanUnique, ls[0]);
  void'(expect_state(0, ls[0], CsE));
  need_bin("owner.CleanUnique.E", base);

  // the same three requests from an owner recorded in O
  note("owner_rerequest: ReadShared from an owner in O that lost its line");
  base = bin_count("owner.ReadShared.O");
  lose_owned_line(1, 2, ls[1]);
  request(1, ReqReadShared, ls[1]);
  void'(expect_state(1, ls[1], CsS));
  void'(expect_state(2, ls[1], CsS));
  need_bin("owner.ReadShared.O", base);

  note("owner_rerequest: ReadUnique from an owner in O that lost its line");
  base = bin_count("owner.ReadUnique.O");
  lose_owned_line(3, 4, ls[2]);
  request(3, ReqReadUnique, ls[2]);
  void'(expect_state(3, ls[2], CsE));
  void'(expect_state(4, ls[2], CsI));
  need_bin("owner.ReadUnique.O", base);

  note("owner_rerequest: CleanUnique from an owner in O that lost its line");
  base = bin_count("owner.CleanUnique.O");
  lose_owned_line(5, 6, ls[3]);
  request(5, ReqCleanUnique, ls[3]);
  void'(expect_state(5, ls[3], CsE));
  void'(expect_state(6, ls[3], CsI));
  need_bin("owner.CleanUnique.O", base);
  expect_err_exact(9, 0);

  // forwarding snoops that find the O owner without its line
  note("owner_rerequest: SnpSharedFwd and SnpOnceFwd to an owner in O that lost its line");
  base = bin_count("fwd.SnpSharedFwd.O.without");
  lose_owned_line(0, 1, ls[4]);
  request(2, ReqReadShared, ls[4]);
  void'(expect_state(2, ls[4], CsS));
  need_bin("fwd.SnpSharedFwd.O.without", base);
  expect_err_exact(9, 1);
  expect_irq(9);

  base = bin_count("fwd.SnpOnceFwd.O.without");
  lose_owned_line(3, 4, ls[5]);
  request(IoNode, ReqReadOnce, ls[5]);
  need_bin("fwd.SnpOnceFwd.O.without", base);
  expect_err_exact(9, 2);

  // the repaired entries serve later requests
  request(5, ReqReadUnique, ls[4]);
  request(6, ReqReadUnique, ls[5]);
endtask

task automatic test_req_err_causes();
  line_t a;
  req_flit_t f;
  int unsigned base;
  a = lines0[0];
  apb_write(0, 'h30, 0);

  note("req_err_causes: Atomic operands not aligned to their size");
  base = bin_count("err.cause.atomic_offset");
  void'(env.io.atomic(a, AtoAdd, 1, 4, 64'd1, 0, 1));
  wait_quiet(3000);
  void'(env.io.atomic(a, AtoUmax, 0, 2, 64'd1, 0, 1));
  wait_quiet(3000);
  expect_err_exact(6, 2);
  need_bin("err.cause.atomic_offset", base);

  note("req_err_causes: request from a node that is not defined");
  base = bin_count("err.cause.agent_undefined");
  f = '0;
  f.op = ReqReadShared;
  f.src = node_t'(IoNode + 1);
  f.tgt = home_node(0);
  f.txn = 8'd17;
  f.addr = a;
  f.allow_retry = 1;
  env.stray_answers++;
  env.send_req(0, f);
  wait_quiet(3000);
  if (env.stray_answers != 0) fail("the request from an undefined node was not answered");
  expect_err_exact(7, 1);
  need_bin("err.cause.agent_undefined", base);
  expect_irq(7);

  // the line is still served after the refused requests
  request(0, ReqReadShared, a);
  void'(expect_state(0, a, CsE));
  void'(env.io.atomic(a, AtoAdd, 1, 8, 64'd5));
  wait_quiet(3000);
endtask

task automatic run_cover_tests(string name, output bit found);
  found = 1;
  case (name)
    "owner_rerequest": test_owner_rerequest();
    "req_err_causes": test_req_err_causes();
    default: found = 0;
  endcase
endtask
