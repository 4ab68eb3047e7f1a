  // Sync engine service bounds at the top level

  // Longest job, J = 3 x NUM_PORTS + 38
  function automatic longint atw_sync_job(int num_ports);
    return longint'(3 * num_ports + 38);
  endfunction

  // An item that reads records is taken at most 8 cycles after the engine
  // is free: 3 cycles for the write-back of the previous job, then 4 words
  // read and 1 cycle to capture the last
  localparam longint ATW_SYNC_LOAD = 8;

  // A requesting work source is taken within C x J, with C = 5 classes
  function automatic longint atw_sync_source_wait(int num_ports);
    return 5 * atw_sync_job(num_ports);
  endfunction

  // A queued record or descriptor of one port is popped within NUM_PORTS x C x J
  function automatic longint atw_sync_pop_wait(int num_ports);
    return longint'(num_ports) * atw_sync_source_wait(num_ports);
  endfunction

  // A due Sync generation or Follow_Up relay entry is served within
  // NUM_DOMAINS x NUM_PORTS services of its source
  function automatic longint atw_sync_entry_wait(int num_ports, int num_domains);
    return longint'(num_domains * num_ports) * atw_sync_source_wait(num_ports);
  endfunction

  // Cycles of 12.5 ns that a frame holds a 1 Gb/s link, preamble and gap included
  function automatic longint atw_wire_cycles(int frame_bytes);
    return (longint'(frame_bytes + 20) * 64 + 99) / 100;
  endfunction

  // Egress delay line depth in beats
  function automatic longint atw_edit_depth(int num_ports);
    return (num_ports <= 4) ? 64'd18 : longint'(num_ports + 14);
  endfunction

  // TX request to sof on PHY TX: the frames that the line order lets go
  // first, each at most the longest frame, then the sof enters the line from
  // 3 cycles after the request and crosses it at one beat per 16 ns of a
  // 1 Gb/s PHY
  localparam longint ATW_TX_REQUEST_TO_LINE = 3;
  function automatic longint atw_egress_wait(int frames_ahead, int longest_bytes, int num_ports);
    return longint'(frames_ahead) * atw_wire_cycles(longest_bytes) + ATW_TX_REQUEST_TO_LINE +
           (atw_edit_depth(num_ports) * 128 + 99) / 100;
  endfunction

  // TX request to sof on an idle port with ready held high, the shortest egress
  function automatic longint atw_egress_least(int num_ports);
    return ATW_TX_REQUEST_TO_LINE + atw_edit_depth(num_ports);
  endfunction

  // A two-step record is committed when the eof beat of its frame is
  // accepted, which a 1 Gb/s PHY takes one beat per 16 ns after the sof
  localparam int ATW_SYNC_FRAME_BYTES = 64;
  function automatic longint atw_record_commit(int frame_bytes);
    return ((longint'(frame_bytes + 1) / 2 - 1) * 128 + 99) / 100;
  endfunction

  // Frames that can go ahead of a request of each line: the frame in
  // progress, the Pdelay lines above it, and the requests of the other
  // domains on the same or a higher line
  function automatic int atw_frames_ahead(logic [3:0] msg_type, int num_domains);
    case (msg_type)
      `ATW_MSG_SYNC: return 2 + (num_domains - 1);
      `ATW_MSG_FOLLOW_UP: return 3 + num_domains + (num_domains - 1);
      default: return 4 + 2 * num_domains + (num_domains - 1);
    endcase
  endfunction

  // Relayed two-step Sync, from the push of the upstream Sync descriptor:
  // pop, the record load and one-cycle job that posts the relay, the Sync
  // generation entry and the Sync request job with its load
  function automatic longint atw_relay_sync_bound(int num_ports, int num_domains, longint egress);
    return atw_sync_pop_wait(num_ports) + ATW_SYNC_LOAD + 1 +
           atw_sync_entry_wait(num_ports, num_domains) + ATW_SYNC_LOAD + 1 + egress;
  endfunction

  // Relayed Follow_Up, from the later of the upstream Follow_Up push and the
  // relayed Sync departure: the pop of that descriptor or record, the pair
  // job, the Follow_Up relay entry and its job
  function automatic longint atw_relay_fu_bound(int num_ports, int num_domains, longint egress);
    return atw_sync_pop_wait(num_ports) + atw_sync_job(num_ports) +
           atw_sync_entry_wait(num_ports, num_domains) + atw_sync_job(num_ports) + egress;
  endfunction

  // Grandmaster Sync, from its deadline: the timer service, the one-cycle
  // timer job, the Sync generation entry and the Sync request job
  function automatic longint atw_gm_sync_bound(int num_ports, int num_domains, longint egress);
    return atw_sync_source_wait(num_ports) + 1 + atw_sync_entry_wait(num_ports, num_domains) + 1 +
           egress;
  endfunction

  // Grandmaster Sync of domain index d offered to the port (txq_valid), from
  // its deadline on the grid
  function automatic longint atw_gm_grid_wait(int num_ports, int num_domains, int d);
    return longint'(2 * d + 2 + num_domains * num_ports) * atw_sync_source_wait(num_ports) + 2;
  endfunction

  // Announce receipt timeout after the push of the last qualified Announce:
  // the descriptor wait of 2 x NUM_PORTS and the sweep of every domain and port
  function automatic longint atw_announce_timeout_late(int num_ports, int num_domains);
    return longint'(2 * num_ports * (num_domains + 1) + 1);
  endfunction

  // Sync receipt timeout after the push of the last accepted Sync: the
  // timer restarts when the descriptor is taken after its record load and
  // fires when the timer source is served
  function automatic longint atw_receipt_timeout_late(int num_ports);
    return atw_sync_pop_wait(num_ports) + ATW_SYNC_LOAD + 1 + atw_sync_source_wait(num_ports) + 1;
  endfunction

  // Announce queued after its interval, from the BMCA transmit rule
  function automatic longint atw_announce_queue_wait(int num_ports, int num_domains);
    return longint'(num_domains * num_ports);
  endfunction
