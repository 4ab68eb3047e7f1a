// Items that wait across sixteen step or domain reset epochs

localparam int SWD_ANNOUNCE_CYCLES = 8000;
localparam logic [15:0] SWD_GM_QUALITY_REG = 'h34;

// BMCA state of domain 0 that an Announce can change, with RX_ANNOUNCE and
// the three discard counters that follow it in counts
typedef struct packed {
  logic [31:0] roles;
  logic [31:0] nbr_status;
  logic [3:0][31:0] counts;
  logic [31:0] info;
  logic [31:0] quality;
  logic [15:0] steps;
  logic [63:0] gm_id;
} swd_bmca_t;

// The PTSF flags of GM_INFO follow the servo, not the Announce
localparam logic [31:0] SWD_INFO_MASK = 32'hFFFF_FF8F;

task automatic swd_bmca_read(output swd_bmca_t b);
  logic [31:0] word;
  for (int c = 0; c < 4; c++) begin
    apb_read(0, BMCA_REG(0, BMCA_RX_ANNOUNCE_REG + 16'(4 * c)), word);
    b.counts[c] = word;
  end
  apb_read(0, ROLE_STATUS(0), b.roles);
  apb_read(0, NBR_STATUS(0), b.nbr_status);
  apb_read(0, GM_INFO(0), word);
  b.info = word & SWD_INFO_MASK;
  apb_read(0, BMCA_REG(0, SWD_GM_QUALITY_REG), b.quality);
  apb_read(0, BMCA_REG(0, BMCA_GM_STEPS_REG), word);
  b.steps = word[15:0];
  apb_read(0, BMCA_REG(0, BMCA_GM_ID_LO_REG), word);
  b.gm_id[31:0] = word;
  apb_read(0, BMCA_REG(0, BMCA_GM_ID_HI_REG), word);
  b.gm_id[63:32] = word;
endtask

function automatic void swd_expect(string label, string name, logic [31:0] seen, logic [31:0] expected);
  if (seen !== expected) inst[0].error($sformatf("%s: %s reads %h, expected %h", label, name, seen, expected));
endfunction

// Case 3: a comparison across count steps of the primary is skipped
task automatic swd_monitor_case(int count);
  string label;
  logic [31:0] compares_before;
  logic [31:0] compares_after;
  longint next_compare;
  label = $sformatf("%0d steps between comparisons", count);
  $display("step_wrap_desc: monitor, %s", label);
  apb_write(0, SET_FRAC(1), 0);
  apb_write(0, SET_NS(1), 32'(int'(SWR_STEP_NS)));
  apb_write(0, SET_SEC_LO(1), 0);
  apb_write(0, SET_SEC_HI(1), 0);
  mon_compare_pair(1, 2, 50, 3);
  mon_periods(2, 1, 2, {label, " before"});

  // Steps right after the check, all before the next comparison
  next_compare = mon_phase_cycle;
  while (next_compare <= inst[0].cycle) next_compare += mon_period;
  apb_read(0, R_MON_COMPARES, compares_before);
  swr_steps(1, count, 0, label);
  mon_stepped = 1;
  $display("step_wrap_desc: %s: steps done at cycle %0d, next comparison near cycle %0d", label, inst[0].cycle,
           next_compare);
  if (inst[0].cycle + 20 >= next_compare) inst[0].error($sformatf("%s: the steps ran into the comparison", label));
  mon_check_period(1, 2, {label, " across the steps"});
  apb_read(0, R_MON_COMPARES, compares_after);
  $display("step_wrap_desc: %s: MON_COMPARES +%0d across the steps, expected +0", label, compares_after - compares_before);
  if (compares_after != compares_before) begin
    inst[0].error($sformatf("%s: MON_COMPARES +%0d across the steps, expected +0 (skipped)", label,
                            compares_after - compares_before));
  end

  // The difference is now beyond the threshold, so the run builds to FAULT
  compares_before = compares_after;
  mon_periods(4, 1, 2, {label, " after"});
  apb_read(0, R_MON_COMPARES, compares_after);
  if (compares_after - compares_before != 4) begin
    inst[0].error($sformatf("%s: MON_COMPARES +%0d over 4 periods", label, compares_after - compares_before));
  end

  // Step back
  mon_step(1, -1000 * longint'(count));
  mon_periods(2, 1, 2, {label, " stepped back"});
  apb_write(0, R_MON_CFG, 0);
endtask

// Send one Announce from the grandmaster and pulse DOM_RESET(0) count times,
// before its sof or from its sof on
task automatic swd_announce(int count, bit before_sof, string label);
  int seen;
  longint start;
  longint sof_cycle;
  longint done_cycle;
  longint eof_cycle;
  atw_phy_record r;
  seen = inst[0].rx_records[0].size();
  sof_cycle = -1;
  done_cycle = -1;
  eof_cycle = -1;
  if (before_sof) begin
    swr_resets(count, label);
    done_cycle = inst[0].cycle;
  end
  start = inst[0].cycle;
  fork
    gm.send_announce();
  join_none
  while (eof_cycle < 0 && inst[0].cycle - start < SWD_ANNOUNCE_CYCLES) begin
    rel_after_tick();
    if (sof_cycle < 0 && swr_rx_sof(`ATW_MSG_ANNOUNCE)) begin
      sof_cycle = inst[0].cycle;
      if (!before_sof) begin
        swr_resets(count, label);
        done_cycle = inst[0].cycle;
      end
    end
    while (swr_next_record(seen, r)) begin
      if (inst[0].frame_type(r.data) == `ATW_MSG_ANNOUNCE) eof_cycle = r.eof_cycle;
    end
  end
  $display("step_wrap_desc: %s: Announce sof at cycle %0d, eof at cycle %0d, resets done at cycle %0d", label,
           sof_cycle, eof_cycle, done_cycle);
  if (sof_cycle < 0 || eof_cycle < 0) inst[0].error($sformatf("%s: the Announce did not reach port 0", label));
  else if (before_sof && done_cycle >= sof_cycle) inst[0].error($sformatf("%s: the resets ran into the Announce", label));
  else if (!before_sof && done_cycle >= eof_cycle) begin
    inst[0].error($sformatf("%s: the resets did not end while the Announce was received", label));
  end
endtask

// Case 4: an Announce from a better grandmaster on slave-capable port 0 is
// taken when the domain resets come before its sof and dropped when they come
// while it is received, even when they bring the domain epoch round
task automatic swd_announce_case(bit auto_roles, int count, bit before_sof);
  string label;
  swd_bmca_t prior;
  swd_bmca_t later;
  swd_bmca_t expected;
  atw_bmca_node_t node;
  atw_bmca_result_t r;
  int configured[ATW_BMCA_PORTS];
  bit capable[ATW_BMCA_PORTS];
  string names[4] = '{"RX_ANNOUNCE", "DISCARD_STEPS", "DISCARD_OWN", "DISCARD_LOOP"};
  label = $sformatf("%0d domain resets during the Announce", count);
  if (before_sof) label = $sformatf("%0d domain resets before the Announce", count);
  if (auto_roles) label = {label, ", automatic roles"};
  else label = {label, ", external roles"};

  // Roles of the domain with and without the Announce stored
  node = atw_bmca_node_default(inst[0].clock_id, NP);
  node.enabled[0] = 1;
  node.enabled[1] = 1;
  foreach (configured[p]) configured[p] = ATW_BMCA_DISABLED;
  foreach (capable[p]) capable[p] = 1;
  configured[0] = ATW_BMCA_SLAVE;
  configured[1] = ATW_BMCA_MASTER;
  r = auto_roles ? atw_bmca_auto(node) : atw_bmca_external(node, configured, 0, capable);

  // Start from the reset state of the domain, with no grandmaster recorded
  swr_resets(1, label);
  rel_after_tick(200);
  swd_bmca_read(prior);
  swd_expect({label, ", before the Announce"}, "ROLE_STATUS", prior.roles, atw_bmca_role_word(r, NP));
  swd_expect({label, ", before the Announce"}, "GM_INFO valid", 32'(prior.info[0]), 0);

  swd_announce(count, before_sof, label);
  rel_after_tick(1500);
  swd_bmca_read(later);
  $display("step_wrap_desc: %s: ROLE_STATUS %h -> %h, GM_INFO %h -> %h, GM_ID %h, RX_ANNOUNCE +%0d, DISCARD +%0d/%0d/%0d",
           label, prior.roles, later.roles, prior.info, later.info, later.gm_id, later.counts[0] - prior.counts[0],
           later.counts[1] - prior.counts[1], later.counts[2] - prior.counts[2], later.counts[3] - prior.counts[3]);

  // A stale Announce changes nothing, and a taken one is stored and counted.
  // With automatic roles the grandmaster is recorded from the next Announce.
  expected = prior;
  if (before_sof) begin
    node.stored_valid[0] = 1;
    node.stored[0] = bmca_model_vec(gm, 0);
    r = auto_roles ? atw_bmca_auto(node) : atw_bmca_external(node, configured, 0, capable);
    expected.roles = atw_bmca_role_word(r, NP);
    expected.counts[0] = prior.counts[0] + 1;
    if (!auto_roles) begin
      expected.info = {8'h0, gm.prio2, gm.prio1, 8'h01};
      expected.quality = gm.quality;
      expected.steps = gm.steps_removed;
      expected.gm_id = gm.clock_id;
    end
  end
  swd_expect(label, "ROLE_STATUS", later.roles, expected.roles);
  swd_expect(label, "NBR_STATUS", later.nbr_status, expected.nbr_status);
  swd_expect(label, "GM_INFO", later.info, expected.info);
  swd_expect(label, "GM_QUALITY", later.quality, expected.quality);
  swd_expect(label, "GM_STEPS_REMOVED", 32'(later.steps), 32'(expected.steps));
  swd_expect(label, "GM_ID_LO", later.gm_id[31:0], expected.gm_id[31:0]);
  swd_expect(label, "GM_ID_HI", later.gm_id[63:32], expected.gm_id[63:32]);
  foreach (names[c]) swd_expect(label, names[c], later.counts[c], expected.counts[c]);
endtask

task automatic test_step_wrap_desc();
  int cases[3] = '{1, 16, 17};
  start_watchdog(1_500_000);
  swr_setup(0);
  inst[0].steps_allowed[1] = 1000;
  for (int d = 1; d < 3; d++) apb_write(0, DOM_CFG(d), dom_cfg_value(1, d));
  fork
    monio_record();
  join_none

  // Case 1, steps while the Sync is received
  foreach (cases[k]) swr_case(4000.0, SWR_STEPS_FROM_SOF, cases[k], $sformatf("%0d APB steps during the Sync", cases[k]));

  // Case 2, domain resets while the Sync is received
  foreach (cases[k]) begin
    swr_case(4000.0, SWR_RESETS_FROM_SOF, cases[k], $sformatf("%0d domain resets during the Sync", cases[k]));
  end
  $display("step_wrap_desc: %0d normal pairs checked against the model", swr_pairs_checked);
  if (swr_pairs_checked != 1 + 2 * $size(cases)) inst[0].error("not every normal pair was checked");

  // Case 3, monitor of domains 1 and 2 across steps of domain 1
  mon_period = 4000;
  mon_checks = 0;
  foreach (cases[k]) swd_monitor_case(cases[k]);
  if (mon_checks != 9 * $size(cases)) inst[0].error($sformatf("%0d monitor checks", mon_checks));

  // Case 4, Announces across domain resets with the configured roles, then
  // with automatic roles, each set ending with the control
  for (int auto_roles = 0; auto_roles < 2; auto_roles++) begin
    if (auto_roles == 1) bmca_auto_setup(0);
    swd_announce_case(auto_roles == 1, 15, 0);
    swd_announce_case(auto_roles == 1, 16, 0);
    swd_announce_case(auto_roles == 1, 16, 1);
  end
  finish(1);
endtask
