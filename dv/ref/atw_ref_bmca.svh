  // BMCA data-set comparison

  localparam int ATW_BMCA_PORTS = `ATW_MAX_PORTS;
  localparam int ATW_BMCA_DISABLED = 0;
  localparam int ATW_BMCA_MASTER = 1;
  localparam int ATW_BMCA_SLAVE = 2;
  localparam int ATW_BMCA_PASSIVE = 3;

  // Priority vector in the order of the comparison
  typedef struct {
    logic [7:0]  prio1;
    logic [31:0] quality;
    logic [7:0]  prio2;
    logic [63:0] gm_id;
    logic [15:0] steps;
    logic [79:0] src_id;
    logic [15:0] rx_port;
  } atw_bmca_vec_t;

  // What one domain of one instance holds
  typedef struct {
    logic [7:0]    prio1;
    logic [31:0]   quality;
    logic [7:0]    prio2;
    logic [63:0]   clock_id;
    int            num_ports;
    bit            enabled[ATW_BMCA_PORTS];
    bit            stored_valid[ATW_BMCA_PORTS];
    atw_bmca_vec_t stored[ATW_BMCA_PORTS];
  } atw_bmca_node_t;

  typedef struct {
    int            role[ATW_BMCA_PORTS];
    bit            is_gm;
    int            slave_port;
    atw_bmca_vec_t best;
    logic [15:0]   sent_steps;
  } atw_bmca_result_t;

  typedef enum int {
    ATW_ANN_QUALIFIED,
    ATW_ANN_OWN,
    ATW_ANN_STEPS,
    ATW_ANN_LOOP
  } atw_ann_verdict_e;

  function automatic logic [223:0] atw_bmca_key(atw_bmca_vec_t v);
    return {v.prio1, v.quality, v.prio2, v.gm_id, v.steps, v.src_id, v.rx_port};
  endfunction

  function automatic logic [111:0] atw_bmca_system(atw_bmca_vec_t v);
    return {v.prio1, v.quality, v.prio2, v.gm_id};
  endfunction

  function automatic atw_bmca_vec_t atw_bmca_vec_of(atw_msg_t msg, int rx_port);
    atw_bmca_vec_t v;
    v.prio1 = msg.prio1;
    v.quality = msg.quality;
    v.prio2 = msg.prio2;
    v.gm_id = msg.gm_id;
    v.steps = msg.steps;
    v.src_id = msg.src_id;
    v.rx_port = 16'(rx_port);
    return v;
  endfunction

  function automatic atw_bmca_node_t atw_bmca_node_default(logic [63:0] clock_id, int num_ports);
    atw_bmca_node_t n;
    n.prio1 = 8'hF8;
    n.quality = 32'hF8FE_4100;
    n.prio2 = 8'hF8;
    n.clock_id = clock_id;
    n.num_ports = num_ports;
    for (int p = 0; p < ATW_BMCA_PORTS; p++) begin
      n.enabled[p] = 0;
      n.stored_valid[p] = 0;
      n.stored[p] = '{default: 0};
    end
    return n;
  endfunction

  // Qualify a received Announce in the order of precedence of the counters
  function automatic atw_ann_verdict_e atw_bmca_qualify(atw_msg_t msg, logic [63:0] clock_id,
                                                        logic [15:0] steps_limit);
    if (msg.src_id[79:16] == clock_id) return ATW_ANN_OWN;
    if (msg.steps >= steps_limit) return ATW_ANN_STEPS;
    if (msg.trace_tlv) begin
      for (int k = 0; k < msg.trace_len; k++) begin
        if (msg.trace[k] == clock_id) return ATW_ANN_LOOP;
      end
    end
    return ATW_ANN_QUALIFIED;
  endfunction

  // Vector this instance sends on port q for a given result
  function automatic atw_bmca_vec_t atw_bmca_sent(atw_bmca_node_t n, atw_bmca_result_t r, int q);
    atw_bmca_vec_t v;
    v = r.best;
    v.steps = r.sent_steps;
    v.src_id = {n.clock_id, 16'(q + 1)};
    v.rx_port = 16'(q);
    return v;
  endfunction

  // Roles with AUTO set: lowest stored vector against the own system identity
  function automatic atw_bmca_result_t atw_bmca_auto(atw_bmca_node_t n);
    atw_bmca_result_t r;
    atw_bmca_vec_t own;
    int best_port;

    own = '{default: 0};
    own.prio1 = n.prio1;
    own.quality = n.quality;
    own.prio2 = n.prio2;
    own.gm_id = n.clock_id;

    // Find the lowest stored vector
    best_port = -1;
    for (int p = 0; p < n.num_ports; p++) begin
      if (!n.enabled[p] || !n.stored_valid[p]) continue;
      if (best_port < 0 || atw_bmca_key(n.stored[p]) < atw_bmca_key(n.stored[best_port])) best_port = p;
    end

    // Slave port or grandmaster
    if (best_port >= 0 && atw_bmca_system(n.stored[best_port]) < atw_bmca_system(own)) begin
      r.is_gm = 0;
      r.slave_port = best_port;
      r.best = n.stored[best_port];
      r.sent_steps = n.stored[best_port].steps + 16'd1;
    end else begin
      r.is_gm = 1;
      r.slave_port = -1;
      r.best = own;
      r.sent_steps = 16'd0;
    end

    // Master or passive on the other ports
    for (int p = 0; p < ATW_BMCA_PORTS; p++) begin
      if (p >= n.num_ports || !n.enabled[p]) r.role[p] = ATW_BMCA_DISABLED;
      else if (p == r.slave_port) r.role[p] = ATW_BMCA_SLAVE;
      else if (n.stored_valid[p] && atw_bmca_key(n.stored[p]) < atw_bmca_key(atw_bmca_sent(n, r, p)))
        r.role[p] = ATW_BMCA_PASSIVE;
      else r.role[p] = ATW_BMCA_MASTER;
    end
    return r;
  endfunction

  // Roles with external port configuration
  function automatic atw_bmca_result_t atw_bmca_external(atw_bmca_node_t n, int configured[ATW_BMCA_PORTS],
                                                         bit sig_required,
                                                         bit nbr_capable[ATW_BMCA_PORTS]);
    atw_bmca_result_t r;
    r.is_gm = 0;
    r.slave_port = -1;
    r.best = '{default: 0};
    r.sent_steps = 0;
    for (int p = 0; p < ATW_BMCA_PORTS; p++) begin
      r.role[p] = ATW_BMCA_DISABLED;
      if (p >= n.num_ports || !n.enabled[p] || (sig_required && !nbr_capable[p])) continue;
      r.role[p] = configured[p];
      if (configured[p] == ATW_BMCA_SLAVE) begin
        if (r.slave_port < 0) r.slave_port = p;
        else r.role[p] = ATW_BMCA_PASSIVE;
      end
    end
    return r;
  endfunction

  // Register value of ROLE_STATUS
  function automatic logic [31:0] atw_bmca_role_word(atw_bmca_result_t r, int num_ports);
    logic [31:0] word;
    word = 0;
    for (int p = 0; p < num_ports && p < 16; p++) word[2*p+:2] = 2'(r.role[p]);
    return word;
  endfunction

  function automatic string atw_bmca_role_name(int role);
    case (role)
      ATW_BMCA_MASTER: return "master";
      ATW_BMCA_SLAVE: return "slave";
      ATW_BMCA_PASSIVE: return "passive";
      default: return "disabled";
    endcase
  endfunction
