// Two Pdelay responders on one port

// Scripted response with its time, responder, kind and transit delay
typedef struct {
  real at_ns;
  bit second;
  bit follow_up;
  real extra_ns;
} review_resp_t;

review_resp_t review_plan[$];
int review_requests;
real review_from_ns;

// Send the planned responses to one Pdelay_Req, in the order of the plan
task automatic review_answer(atw_msg_t req, atw_fine_t t2, real t_rx_ns, review_resp_t plan[$]);
  atw_fine_t t3[2];
  foreach (plan[k]) begin
    atw_msg_t msg;
    logic [79:0] wts;
    real depart;
    wait_until_ns(t_rx_ns + plan[k].at_ns);
    msg = gm.new_msg(plan[k].follow_up ? `ATW_MSG_PDELAY_RFU : `ATW_MSG_PDELAY_RESP);
    if (plan[k].second) msg.src_id = {gm.second_id, 16'd1};
    msg.seq = req.seq;
    msg.req_id = req.src_id;
    if (plan[k].follow_up) begin
      wts = atw_fine_to_wts(t3[plan[k].second]);
      msg.origin = wts;
      msg.corr = atw_fine_to_ivl(t3[plan[k].second] - atw_wts_to_fine(wts));
    end else begin
      msg.flags[`ATW_FLAG_TWO_STEP] = 1'b1;
      wts = atw_fine_to_wts(t2);
      msg.origin = wts;
      msg.corr = atw_fine_to_ivl(t2 - atw_wts_to_fine(wts));
    end
    gm.send_raw(gm.frame_of(msg), 0, plan[k].extra_ns, depart);
    if (!plan[k].follow_up) t3[plan[k].second] = gm.osc.local_fine(depart);
  end
endtask

// Answer every Pdelay_Req of instance 0 port 0 with the plan in force. Requests
// that arrived before from_ns stay unanswered, because the model cannot tell
// which of them the register writes abandoned.
task automatic review_responder(real from_ns);
  atw_wire_frame f;
  review_requests = 0;
  review_from_ns = from_ns;
  forever begin
    link[0].up.mbx.get(f);
    wait_until_ns(f.arrive_ns + real'(f.data.size()) * link[0].up.byte_ns());
    if (!f.err && atw_fcs_ok(f.data)) begin
      atw_parsed_t parsed;
      parsed = atw_parse(f.data);
      if (parsed.is_ptp && parsed.msg.msg_type == `ATW_MSG_PDELAY_REQ && f.arrive_ns >= review_from_ns) begin
        review_resp_t plan[$];
        atw_fine_t t2;
        plan = review_plan;
        t2 = gm.osc.local_fine(f.arrive_ns);
        review_requests++;
        fork
          review_answer(parsed.msg, t2, f.arrive_ns, plan);
        join_none
      end
    end
  end
endtask

// Plan one responder with the given turnaround and transit delay
function automatic void review_single(real turnaround_ns, real extra_ns);
  review_plan.delete();
  review_plan.push_back('{turnaround_ns, 0, 0, extra_ns});
  review_plan.push_back('{turnaround_ns + 1500.0, 0, 1, 0.0});
endfunction

// Wait for the next exchange of instance 0 port 0 to finish
task automatic review_next_exchange(real interval_ns);
  int seen;
  seen = review_requests;
  while (review_requests == seen) wait_ns(1000.0);
  wait_ns(0.5 * interval_ns);
endtask

// Compare meanLinkDelay and neighborRateRatio with the true link and oscillators
task automatic review_pd_truth(int p, atw_osc neighbour, real link_ns, real tolerance_ns, string when);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] ratio;
  real mld_ns;
  real nrr_ppm;
  real true_ppm;
  apb_read(0, MEAN_LINK_DELAY_LO(p), low);
  apb_read(0, MEAN_LINK_DELAY_HI(p), high);
  apb_read(0, NRR(p), ratio);
  mld_ns = real'(atw_ivl_t'({high, low})) / 65536.0;
  nrr_ppm = real'(int'(ratio)) / 2.0 ** 41 * 1.0e6;
  true_ppm = ((1.0 + 1.0e-6 * neighbour.ppm_at(now_ns())) / (1.0 + 1.0e-6 * inst[0].osc.ppm_at(now_ns())) - 1.0) * 1.0e6;
  $display("pdelay %s: port %0d meanLinkDelay %0.3f ns (link %0.3f ns), NRR %0.3f ppm (true %0.3f ppm)",
           when, p, mld_ns, link_ns, nrr_ppm, true_ppm);
  if (mld_ns - link_ns > tolerance_ns || link_ns - mld_ns > tolerance_ns) begin
    inst[0].error($sformatf("%s: port %0d meanLinkDelay %0.3f ns, true link %0.3f ns", when, p, mld_ns, link_ns));
  end
  if (nrr_ppm - true_ppm > 25.0 || true_ppm - nrr_ppm > 25.0) begin
    inst[0].error($sformatf("%s: port %0d neighborRateRatio %0.3f ppm, true %0.3f ppm", when, p, nrr_ppm, true_ppm));
  end
endtask

// Read the peer delay STATUS of instance 0 port 0 and compare its fields
task automatic review_status(string when, bit capable, bit blocked, int lost_run);
  logic [31:0] status;
  apb_read(0, PD_STATUS(0), status);
  $display("two_responders: %s, STATUS %h", when, status);
  if (status[0] !== capable) inst[0].error($sformatf("%s: asCapable %0d, expected %0d", when, status[0], capable));
  if (status[3] !== blocked) inst[0].error($sformatf("%s: blocked %0d, expected %0d", when, status[3], blocked));
  if (int'(status[15:8]) != lost_run) begin
    inst[0].error($sformatf("%s: %0d lost in a row, expected %0d", when, status[15:8], lost_run));
  end
endtask

task automatic test_two_responders();
  localparam int PD_CYCLES = 10000;
  real interval_ns;
  logic [31:0] multi_before;
  logic [31:0] multi_after;
  string order_name[3] = '{"Resp_A Resp_B FU_B FU_A", "Resp_A FU_A Resp_B FU_B", "Resp_B Resp_A FU_A FU_B"};
  int multi_sent;
  start_watchdog(3_000_000);
  hops = 1;
  build_line(1, 150.0);
  gm.enabled = 0;
  gm.osc.set_freq_ppm(60.0);
  set_oscillator(inst[0].osc, 20.0, 0.0);
  review_single(2000.0, 0.0);
  power_up(1);
  configure(0);

  // Shorten the interval, turn the gate off and raise the block limit
  interval_ns = real'(PD_CYCLES) * 12.5;
  apb_write(0, PD_TIMEOUT, PD_CYCLES / 2);
  apb_write(0, PD_INTERVAL, PD_CYCLES);
  apb_write(0, PD_GATE, 0);
  apb_write(0, PDELAY('h018), 255);
  inst[0].pd_model[0].gate = 0;
  fork
    review_responder(now_ns());
  join_none

  // Settle on single-responder exchanges
  for (int n = 0; n < 8; n++) review_next_exchange(interval_ns);
  check_pdelay_registers(0, 0);
  review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, "single responder");

  // A Pdelay_Resp_Follow_Up of another sourcePortIdentity does not belong to the exchange
  review_plan.delete();
  review_plan.push_back('{1500.0, 0, 0, 0.0});
  review_plan.push_back('{2500.0, 1, 1, 0.0});
  review_plan.push_back('{3500.0, 0, 1, 0.0});
  $display("two_responders: Resp_A FU_B FU_A, FU_B from another responder");
  review_next_exchange(interval_ns);
  review_single(2000.0, 0.0);
  check_pdelay_registers(0, 0);
  review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, "Follow_Up of another responder");

  // ALLOWED_LOST 2: the second unanswered exchange in a row clears asCapable
  apb_write(0, PDELAY('h014), 2);
  review_next_exchange(interval_ns);
  review_plan.delete();
  for (int lost = 1; lost <= 2; lost++) begin
    review_next_exchange(interval_ns);
    wait_ns(0.25 * interval_ns);
    review_status($sformatf("%0d unanswered", lost), lost < 2, 0, lost);
  end
  review_single(2000.0, 0.0);
  review_next_exchange(interval_ns);
  wait_ns(0.25 * interval_ns);
  review_status("answered after the losses", 1, 0, 0);

  // MULTI_RESP_LIMIT 2: the second two-responder exchange in a row blocks the port
  apb_write(0, PDELAY('h01C), PD_CYCLES * 2);
  apb_write(0, PDELAY('h018), 2);
  for (int round = 1; round <= 2; round++) begin
    review_plan.delete();
    review_plan.push_back('{1500.0, 0, 0, 0.0});
    review_plan.push_back('{2500.0, 1, 0, 0.0});
    review_next_exchange(interval_ns);
    review_status($sformatf("%0d two-responder exchanges in a row", round), round < 2, round == 2, 0);
  end

  // The first exchange completed after the pause lifts the block
  review_single(2000.0, 0.0);
  review_next_exchange(interval_ns);
  wait_ns(0.25 * interval_ns);
  review_status("completed after the pause", 1, 0, 0);

  // Restore the limits for the orders below
  apb_write(0, PDELAY('h014), 9);
  apb_write(0, PDELAY('h018), 255);
  review_next_exchange(interval_ns);
  check_pdelay_registers(0, 0);
  review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, "after the block");
  apb_read(0, PD_MULTI_RESP(0), multi_before);

  // Play three orders of two responders with different turnarounds, then one again
  multi_sent = 0;
  for (int round = 0; round < 2; round++) begin
    for (int order = 0; order < 3; order++) begin
      review_plan.delete();
      case (order)
        0: begin
          review_plan.push_back('{1500.0, 0, 0, 0.0});
          review_plan.push_back('{2500.0, 1, 0, 0.0});
          review_plan.push_back('{3500.0, 1, 1, 0.0});
          review_plan.push_back('{4500.0, 0, 1, 0.0});
        end
        1: begin
          review_plan.push_back('{1500.0, 0, 0, 0.0});
          review_plan.push_back('{2500.0, 0, 1, 0.0});
          review_plan.push_back('{5500.0, 1, 0, 0.0});
          review_plan.push_back('{6500.0, 1, 1, 0.0});
        end
        default: begin
          review_plan.push_back('{1200.0, 1, 0, 0.0});
          review_plan.push_back('{3200.0, 0, 0, 0.0});
          review_plan.push_back('{4200.0, 0, 1, 0.0});
          review_plan.push_back('{5200.0, 1, 1, 0.0});
        end
      endcase
      $display("two_responders: round %0d order %s", round, order_name[order]);
      review_next_exchange(interval_ns);
      multi_sent++;
      review_single(2000.0, 0.0);
      check_pdelay_registers(0, 0);
      review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, order_name[order]);
      review_next_exchange(interval_ns);
      review_next_exchange(interval_ns);
      check_pdelay_registers(0, 0);
      review_pd_truth(0, gm.osc, link[0].mean_ns, 2.0, "single after two");
    end
  end

  // Check that every two-responder exchange counts once
  apb_read(0, PD_MULTI_RESP(0), multi_after);
  $display("two_responders: MULTI_RESP %0d -> %0d after %0d two-responder exchanges", multi_before,
           multi_after, multi_sent);
  if (multi_after - multi_before != multi_sent) begin
    inst[0].error($sformatf("MULTI_RESP moved by %0d, expected %0d", multi_after - multi_before, multi_sent));
  end
  finish(1);
endtask
