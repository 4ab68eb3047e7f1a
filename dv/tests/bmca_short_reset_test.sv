// BMCA across short port and domain resets

localparam int BSR_PD_CYCLES = 2000;
localparam int BSR_RECEIPT_CYCLES = 2000;
localparam int BSR_ROLE_READS = 12;
localparam int BSR_IRQ_ANNOUNCE = 10;

atw_gm bsr_neighbour;
atw_bmca_node_t bsr_node;
int bsr_bad_offsets;

// Queue an APB access without waiting, so that the next one follows it back to back
function automatic atw_apb_req bsr_queue(bit write, logic [15:0] addr, logic [31:0] data);
  atw_apb_req req;
  req = new();
  req.write = write;
  req.addr = addr;
  req.data = data;
  req.strb = write ? 4'hF : 4'h0;
  req.finished = 0;
  inst[0].apb.queue.push_back(req);
  return req;
endfunction

task automatic bsr_wait_access(atw_apb_req req);
  while (!req.finished) @(apb_done_put);
  if (req.slverr) inst[0].error($sformatf("APB access to %h completed with PSLVERR", req.addr));
endtask

// Wait until the cycle count modulo period is phase, just after the tick
task automatic bsr_wait_phase(int period, int phase);
  rel_after_tick();
  while (inst[0].cycle % period != phase) rel_after_tick();
endtask

// Wait just after a tick until the data-set comparison reads the given entry. Take the
// phase from the sweep itself, because every stored Announce holds it for a cycle and
// the cycle count would meet the same sweep phase after each store.
task automatic bsr_wait_sweep(int entry);
  rel_after_tick();
  while (int'(g_node[0].dut.u_bmca.u_cmp.sweep_dom_reg) * NP + int'(g_node[0].dut.u_bmca.u_cmp.sweep_port_reg) != entry) begin
    rel_after_tick();
  end
endtask

function automatic logic [31:0] bsr_all_roles(int role);
  logic [31:0] word;
  word = 0;
  for (int p = 0; p < NP; p++) word[2*p+:2] = 2'(role);
  return word;
endfunction

// Poll ROLE_STATUS(0) until it reads the model's word
task automatic bsr_wait_roles(atw_bmca_result_t r, int limit_cycles, string what);
  logic [31:0] roles;
  logic [31:0] expected;
  int waited;
  expected = atw_bmca_role_word(r, NP);
  waited = 0;
  apb_read(0, ROLE_STATUS(0), roles);
  while (roles !== expected && waited < limit_cycles) begin
    wait_cycles(0, 20);
    waited += 20;
    apb_read(0, ROLE_STATUS(0), roles);
  end
  if (roles !== expected) begin
    inst[0].error($sformatf("%s: ROLE_STATUS %h (%s), model %h (%s) after %0d cycles", what, roles,
                            bmca_roles_text(roles), expected, bmca_roles_text(expected), waited));
  end
endtask

task automatic bsr_wait_capable(int p, int limit_cycles);
  logic [31:0] status;
  int waited;
  waited = 0;
  apb_read(0, PD_STATUS(p), status);
  while (!status[0] && waited < limit_cycles) begin
    wait_cycles(0, 200);
    waited += 200;
    apb_read(0, PD_STATUS(p), status);
  end
  if (!status[0]) inst[0].error($sformatf("port %0d not asCapable after %0d cycles, PD_STATUS %h", p, waited, status));
endtask

// ------------------------------------------------------------------
// Models on every port

task automatic bsr_build();
  build_line(1, 100.0);
  partner = null;

  // Head grandmaster on port 0 sends only when the test asks
  gm.enabled = 0;

  // Better grandmaster on port 1, one Announce at a time
  bsr_neighbour = new("neighbour1", 64'h00_1B_19_FF_FE_00_00_C0);
  bsr_neighbour.tx_wire = link[1].up;
  bsr_neighbour.rx_wire = link[1].down;
  bsr_neighbour.link_mean_ns = 100.0;
  bsr_neighbour.log_announce = 8'(LOG_ANNOUNCE);
  bsr_neighbour.prio1 = 8'd50;
  bsr_neighbour.enabled = 0;

  // Peer delay responders on the other ports
  for (int p = 2; p < NP; p++) begin
    atw_link side;
    atw_node node;
    side = new($sformatf("side%0d", p));
    side.set_delay(100.0, 0.0);
    side.down.to_model = 1;
    node = new($sformatf("neighbour%0d", p), 64'h00_1B_19_FF_FE_00_0F_00 | 64'(p));
    node.rx_wire = side.down;
    node.tx_wire = side.up;
    node.link_mean_ns = 100.0;
    inst[0].tx_wire[p] = side.down;
    inst[0].rx_wire[p] = side.up;
    inst[0].link_up[p] = 1;
    node.run();
  end
  for (int p = 0; p < NP; p++) inst[0].master_port[p] = 0;
endtask

task automatic bsr_configure();
  configure(0);
  for (int p = 2; p < NP; p++) begin
    apb_write(0, PORT_REG(p, TX_SRC_MAC_LO), {inst[0].clock_id[31:24], 8'h00, 8'h10, 8'(p)});
    apb_write(0, PORT_REG(p, TX_SRC_MAC_HI), 32'h0002);
  end
  apb_write(0, PD_INTERVAL, BSR_PD_CYCLES);
  apb_write(0, PD_TIMEOUT, BSR_PD_CYCLES / 2);
  apb_write(0, SYNC_RECEIPT_TIMEOUT(0), 40 * ANNOUNCE_CYCLES);
  apb_write(0, IRQ_ENABLE, 32'(1 << BSR_IRQ_ANNOUNCE));
endtask

// ------------------------------------------------------------------
// Case 1, automatic roles: no slave port until an Announce is stored again

// One Announce of the better grandmaster makes port 1 slave
task automatic bsr_store_neighbour(string what);
  bsr_neighbour.send_announce();
  bsr_node.stored_valid[1] = 1;
  bsr_node.stored[1] = bmca_model_vec(bsr_neighbour, 1);
  bsr_wait_roles(atw_bmca_auto(bsr_node), 4000, what);
endtask

// Pulse the reset back to back and read ROLE_STATUS in every access after it
task automatic bsr_role_trial(bit port_reset, int phase);
  atw_apb_req pulse[2];
  atw_apb_req reads[BSR_ROLE_READS];
  logic [15:0] addr;
  logic [31:0] mask;
  string kind;
  string seen;
  bit bad;
  kind = port_reset ? "port 1 reset" : "domain reset";
  addr = port_reset ? PORT_RESET : DOM_RESET;
  mask = port_reset ? 32'h2 : 32'h1;
  bsr_store_neighbour($sformatf("%s, phase %0d, before the reset", kind, phase));

  // Pulse at a fixed phase of the sweep
  bsr_wait_sweep(phase);
  if (port_reset) inst[0].port_reset[1] = 1;
  pulse[0] = bsr_queue(1, addr, mask);
  pulse[1] = bsr_queue(1, addr, 0);
  foreach (reads[n]) reads[n] = bsr_queue(0, ROLE_STATUS(0), 0);
  bsr_wait_access(pulse[1]);
  inst[0].port_reset[1] = 0;
  foreach (reads[n]) bsr_wait_access(reads[n]);

  // Every read before the next Announce shows disabled or master only
  bad = 0;
  seen = "";
  foreach (reads[n]) begin
    logic [31:0] roles;
    roles = reads[n].data;
    seen = {seen, $sformatf(" %h", roles[2*NP-1:0])};
    for (int p = 0; p < NP; p++) begin
      if (roles[2*p+:2] != 2'(ROLE_DISABLED) && roles[2*p+:2] != 2'(ROLE_MASTER)) bad = 1;
    end
  end
  $display("bmca_short_reset: %s, phase %2d, ROLE_STATUS after the pulse:%s%s", kind, phase, seen,
           bad ? "  <- slave or passive with no stored vector" : "");
  if (bad) begin
    bsr_bad_offsets++;
    inst[0].error($sformatf("%s at phase %0d: ROLE_STATUS showed a slave or passive port before an Announce was stored again:%s",
                            kind, phase, seen));
  end

  // The vector is gone, so every enabled port is master
  bsr_node.stored_valid[1] = 0;
  if (port_reset) bsr_wait_capable(1, 40 * BSR_PD_CYCLES);
  bsr_wait_roles(atw_bmca_auto(bsr_node), 200, $sformatf("%s, phase %0d, after the reset", kind, phase));
endtask

task automatic bsr_case_roles();
  int period;
  period = NP * ND;
  $display("bmca_short_reset: case 1, AUTO, better grandmaster on port 1, sweep of %0d cycles", period);
  apb_write(0, PORT_ROLE(0), bsr_all_roles(ROLE_MASTER));
  apb_write(0, BMCA_CFG(0), BMCA_CFG_AUTO);
  bsr_node = atw_bmca_node_default(inst[0].clock_id, NP);
  for (int p = 0; p < NP; p++) bsr_node.enabled[p] = 1;
  bsr_wait_roles(atw_bmca_auto(bsr_node), 2000, "AUTO, no stored vector");

  // Domain reset and port reset at every phase of the sweep
  bsr_bad_offsets = 0;
  for (int phase = 0; phase < period; phase++) bsr_role_trial(0, phase);
  $display("bmca_short_reset: domain reset, %0d of %0d phases showed a stale role", bsr_bad_offsets, period);
  bsr_bad_offsets = 0;
  for (int phase = 0; phase < period; phase++) bsr_role_trial(1, phase);
  $display("bmca_short_reset: port 1 reset, %0d of %0d phases showed a stale role", bsr_bad_offsets, period);
endtask

// ------------------------------------------------------------------
// Case 2, external roles: the receipt timeout runs again after a domain reset

// Pulse DOM_RESET back to back, then watch irq for one timeout of port 0
task automatic bsr_timeout_trial(int phase, int period, string what);
  atw_apb_req pulse[2];
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] status;
  longint clear_setup;
  longint irq_at;
  longint early;
  longint late;
  apb_read(0, BMCA_REG(0, BMCA_ANN_TIMEOUT_REG), count_before);
  if (inst[0].vif.irq !== 1'b0) inst[0].error($sformatf("%s: irq high before the reset", what));

  if (phase >= 0) bsr_wait_phase(period, phase);
  pulse[0] = bsr_queue(1, DOM_RESET, 32'h1);
  pulse[1] = bsr_queue(1, DOM_RESET, 32'h0);

  // Take the setup cycle of the clearing write as the end of the reset
  clear_setup = inst[0].cycle + 8;
  early = clear_setup + BSR_RECEIPT_CYCLES;
  late = early + 2 * NP * (ND + 1) + 1 + 16;
  irq_at = -1;
  while (inst[0].cycle < late) begin
    rel_after_tick();
    if (irq_at < 0 && inst[0].vif.irq === 1'b1) irq_at = inst[0].cycle;
  end
  bsr_wait_access(pulse[1]);
  apb_read(0, BMCA_REG(0, BMCA_ANN_TIMEOUT_REG), count_after);
  $display("bmca_short_reset: %s, irq %s, ANN_TIMEOUT moved by %0d (window %0d to %0d cycles)", what,
           irq_at < 0 ? "never rose" : $sformatf("rose %0d cycles after the reset", irq_at - clear_setup),
           count_after - count_before, early - clear_setup, late - clear_setup);
  if (irq_at < 0 || irq_at < early || count_after - count_before != 1) begin
    bsr_bad_offsets++;
    inst[0].error($sformatf("%s: Announce receipt timeout %s, ANN_TIMEOUT moved by %0d, expected one between %0d and %0d cycles after the reset",
                            what, irq_at < 0 ? "not signalled" : $sformatf("at %0d cycles", irq_at - clear_setup),
                            count_after - count_before, early - clear_setup, late - clear_setup));
  end

  // Clear IRQ bit 10 for the next trial
  apb_write(0, IRQ_STATUS, 32'(1 << BSR_IRQ_ANNOUNCE));
  apb_read(0, IRQ_STATUS, status);
  if (status[BSR_IRQ_ANNOUNCE]) inst[0].error($sformatf("%s: IRQ bit 10 still set after its clear", what));
endtask

// Send one Announce on port 0 and return the cycle of its eof on PHY RX
task automatic bsr_announce_port0(output longint eof_cycle);
  longint sof;
  fork
    gm.send_announce();
  join_none
  sof = -1;
  eof_cycle = -1;
  for (int n = 0; n < 20000 && eof_cycle < 0; n++) begin
    rel_after_tick();
    if (sof < 0 && inst[0].vif.phy_rx_valid[0] === 1'b1 && inst[0].vif.phy_rx_sof[0] === 1'b1 &&
        inst[0].rx_frame[0] != null && inst[0].frame_type(inst[0].rx_frame[0].data) == `ATW_MSG_ANNOUNCE) begin
      sof = inst[0].cycle;
    end
    if (sof >= 0 && inst[0].vif.phy_rx_valid[0] === 1'b1 && inst[0].vif.phy_rx_eof[0] === 1'b1) eof_cycle = inst[0].cycle;
  end
  if (eof_cycle < 0) inst[0].error("no Announce reached PHY RX of port 0");
endtask

task automatic bsr_case_timeout();
  int period;
  int configured[ATW_BMCA_PORTS];
  bit capable[ATW_BMCA_PORTS];
  logic [31:0] count;
  int waited;
  period = 2 * NP * ND;
  $display("bmca_short_reset: case 2, external roles, port 0 slave, ANN_RECEIPT_TIMEOUT %0d, sweep of %0d cycles",
           BSR_RECEIPT_CYCLES, period);
  apb_write(0, BMCA_CFG(0), 0);
  apb_write(0, PORT_ROLE(0), (bsr_all_roles(ROLE_MASTER) & ~32'h3) | ROLE_SLAVE);
  apb_write(0, ANN_RECEIPT_TIMEOUT(0), BSR_RECEIPT_CYCLES);

  // Start from a domain reset longer than any sweep
  apb_write(0, DOM_RESET, 32'h1);
  apb_write(0, BMCA_REG(0, BMCA_ANN_TIMEOUT_REG), 0);
  wait_cycles(0, 8 * period);
  apb_write(0, DOM_RESET, 32'h0);
  foreach (configured[p]) configured[p] = (p == 0) ? ROLE_SLAVE : ROLE_MASTER;
  foreach (capable[p]) capable[p] = 1;
  bsr_wait_roles(atw_bmca_external(bsr_node, configured, 0, capable), 2000, "external roles");

  // First loss of the Announces on port 0
  waited = 0;
  apb_read(0, BMCA_REG(0, BMCA_ANN_TIMEOUT_REG), count);
  while (count == 0 && waited < 4 * BSR_RECEIPT_CYCLES) begin
    wait_cycles(0, 100);
    waited += 100;
    apb_read(0, BMCA_REG(0, BMCA_ANN_TIMEOUT_REG), count);
  end
  $display("bmca_short_reset: ANN_TIMEOUT %0d after %0d cycles with no Announce", count, waited);
  if (count != 1) inst[0].error($sformatf("ANN_TIMEOUT %0d before the resets, expected 1", count));
  apb_write(0, IRQ_STATUS, 32'(1 << BSR_IRQ_ANNOUNCE));

  // Domain reset at every phase of the timeout sweep
  bsr_bad_offsets = 0;
  for (int phase = 0; phase < period; phase++) begin
    bsr_timeout_trial(phase, period, $sformatf("domain reset, phase %2d", phase));
  end
  $display("bmca_short_reset: domain reset, %0d of %0d phases lost or misplaced the timeout", bsr_bad_offsets,
           period);

  // An Announce 1500 cycles ahead of the reset must not shorten the wait after it
  bsr_bad_offsets = 0;
  for (int round = 0; round < 4; round++) begin
    longint eof_cycle;
    bsr_announce_port0(eof_cycle);
    while (inst[0].cycle + 8 < eof_cycle + 1500 + 9 * round) rel_after_tick();
    bsr_timeout_trial(-1, period, $sformatf("Announce, reset %0d cycles after its eof", 1500 + 9 * round));
  end
  $display("bmca_short_reset: Announce ahead of the reset, %0d of 4 rounds timed out early or never", bsr_bad_offsets);
endtask

task automatic test_bmca_short_reset();
  start_watchdog(1_500_000);
  hops = 1;
  bsr_build();
  set_oscillator(inst[0].osc, 20.0, 0.0);
  power_up(1);
  bsr_configure();
  gm.run();
  bsr_neighbour.run();
  for (int p = 0; p < NP; p++) bsr_wait_capable(p, 40 * BSR_PD_CYCLES);

  bsr_case_roles();
  bsr_case_timeout();
  finish(1);
endtask
