// =============================================================================
// tb_frame.sv : gy_frame random testbench against the reference deframer
// =============================================================================

module tb_frame;
  import gy_pkg::*;
  import tb_frame_ref::*;

  parameter int unsigned SESSIONS = GY_MAX_SESSIONS;

  // ---- Constants ------------------------------------------------------------

  localparam int unsigned HDR_UNTAGGED  = 54;
  localparam int unsigned HDR_TAGGED    = 58;
  localparam int unsigned FRAME_MIN     = 60;
  localparam int unsigned FCS_BYTES     = 4;
  localparam int unsigned IFG_MIN       = 5;
  localparam int unsigned BEAT_DELAY    = 3;
  localparam int unsigned STREAM_DELAY  = 5;
  localparam int unsigned COMMIT_DELAY  = 3;
  localparam int unsigned SUMMARY_LIMIT = 5;
  localparam int unsigned MARK_LIMIT    = 8;
  localparam int unsigned TS_DELAY      = 2;
  localparam int unsigned MAX_PRINTS    = 25;

  // Payload beats counted against the room ahead of the records they make
  localparam int unsigned ROOM_BEAT_CYCLES  = 4;
  localparam int unsigned ROOM_SES_PER_BEAT = 3;

  // With +no_room the bench ignores frame_tcprx_room and delivers every
  // segment. The commit FIFO holds at least one full segment of the shortest
  // application message (12-byte reject), so a good frame may then be killed
  // for space only when more records than that would be held, and above
  // FIFO_HIGH held records a commit is taken as an overflow.
  localparam int unsigned FIFO_LOW      = SEG_MAX / GY_VLEN_REJECT;
  localparam int unsigned FIFO_HIGH     = 512;

  // ---- DUT ------------------------------------------------------------------

  logic             clk;
  logic             rst_n;
  gy_acc_beat_t     tcprx_frame_beat;
  gy_rx_verdict_t   rxparse_verdict;
  logic             tcprx_frame_clear_valid;
  gy_sess_t         tcprx_frame_clear_session;
  logic             rxparse_frame_hdr_valid;
  gy_ts_t           time_frame_rx_ts;
  gy_room_t         frame_tcprx_room;
  logic             dec_tvalid;
  logic [63:0]      dec_tdata;
  logic [7:0]       dec_tkeep;
  logic             dec_tlast;
  gy_dec_user_t     dec_tuser;
  gy_frame_commit_t frame_session_commit;
  logic             frame_session_rec_valid;
  gy_vrec_t         frame_session_rec;
  logic             session_frame_rec_ready;
  logic             frame_ordtab_rec_valid;
  gy_vrec_t         frame_ordtab_rec;
  logic             ordtab_frame_rec_ready;
  logic             frame_init_done;

  gy_frame #(
      .SESSIONS(SESSIONS)
  ) u_frame (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tcprx_frame_beat         (tcprx_frame_beat),
      .rxparse_verdict          (rxparse_verdict),
      .tcprx_frame_clear_valid  (tcprx_frame_clear_valid),
      .tcprx_frame_clear_session(tcprx_frame_clear_session),
      .rxparse_frame_hdr_valid  (rxparse_frame_hdr_valid),
      .time_frame_rx_ts         (time_frame_rx_ts),
      .frame_tcprx_room         (frame_tcprx_room),
      .dec_tvalid               (dec_tvalid),
      .dec_tdata                (dec_tdata),
      .dec_tkeep                (dec_tkeep),
      .dec_tlast                (dec_tlast),
      .dec_tuser                (dec_tuser),
      .frame_session_commit     (frame_session_commit),
      .frame_session_rec_valid  (frame_session_rec_valid),
      .frame_session_rec        (frame_session_rec),
      .session_frame_rec_ready  (session_frame_rec_ready),
      .frame_ordtab_rec_valid   (frame_ordtab_rec_valid),
      .frame_ordtab_rec         (frame_ordtab_rec),
      .ordtab_frame_rec_ready   (ordtab_frame_rec_ready),
      .frame_init_done          (frame_init_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---- Test state -----------------------------------------------------------

  string       test_name;
  longint unsigned seed;
  tb_rng       rng;
  int unsigned errors;
  longint      now;
  bit          running;
  bit          debug;
  bit          is_random;
  int unsigned max_prints;
  bit          draining;

  // Stimulus settings, set per test
  int unsigned frames_total;
  int unsigned weights[TYPE_COUNT];
  int unsigned use_sessions[$];
  int unsigned kill_pct;
  int unsigned corrupt_pct;
  int unsigned overlap_pct;
  int unsigned dup_pct;
  int unsigned empty_pct;
  int unsigned host_pct;
  int unsigned vlan_pct;
  int unsigned lane4_pct;
  int unsigned restart_permille;
  int unsigned gap_max;
  int unsigned same_session_pct;
  len_mode_e   len_mode;
  int unsigned fixed_len;
  int unsigned ready_session_pct;
  int unsigned ready_ordtab_pct;
  int unsigned ready_burst_pct;
  bit          session_holds;
  bit          room_check;
  int unsigned session_gap;
  int unsigned replay_pct;
  int unsigned replay_back_min;
  int unsigned replay_back_max;
  int unsigned replay_ahead_permille;
  longint      watchdog;

  // Per-session model
  venue_stream stream[SESSIONS];
  ref_state    committed[SESSIONS];
  int unsigned rcv_nxt[SESSIONS];
  int unsigned predicted[SESSIONS];
  int unsigned conn_id[SESSIONS];
  bit          dead[SESSIONS];
  bit          clear_wanted[SESSIONS];
  longint      clear_cycle[SESSIONS];
  int unsigned plans_open[SESSIONS];
  bit          seg_open[SESSIONS];
  int unsigned error_kills[SESSIONS];
  bit          cut_killed[SESSIONS];
  int unsigned shrink[SESSIONS];

  // Driver
  frame_plan   plans[$];
  longint      next_pos;
  int unsigned frames_started;
  int unsigned last_session;
  int unsigned seg_serial;
  gy_ts_t      ts_level;
  longint      beat_history[$];

  // Checker
  seg_info     expected_out[longint];
  int unsigned expected_beat[longint];
  seg_info     mark_queue[$];
  seg_info     unresolved[$];
  exp_rec_t    exp_session_q[$];
  exp_rec_t    exp_ordtab_q[$];
  gy_vrec_t    obs_session_q[$];
  gy_vrec_t    obs_ordtab_q[$];
  longint      obs_session_cycle[$];
  longint      obs_ordtab_cycle[$];
  longint unsigned committed_records;
  longint unsigned popped_records;
  longint unsigned committed_session_records;
  longint unsigned popped_session_records;
  bit          hold_session;
  bit          hold_ordtab;
  int unsigned burst_left;
  bit          prev_session_valid;
  bit          prev_session_ready;
  gy_vrec_t    prev_session_rec;
  bit          prev_ordtab_valid;
  bit          prev_ordtab_ready;
  gy_vrec_t    prev_ordtab_rec;

  // Counters for the scenario checks
  int unsigned n_segments;
  int unsigned n_commits;
  int unsigned n_kills;
  int unsigned n_fifo_kills;
  int unsigned n_error_kills;
  int unsigned n_error_commits;
  int unsigned n_records;
  int unsigned n_three_end_beats;
  int unsigned n_mixed_three;
  int unsigned n_split3;
  int unsigned n_end_pos1;
  int unsigned n_end_pos2;
  int unsigned n_bulletin_spans;
  int unsigned n_mark_data;
  int unsigned n_mark_null;
  int unsigned n_tail_gap[4];
  int unsigned n_hb_full;
  int unsigned n_clears;
  int unsigned n_overlap;
  int unsigned n_dup;
  int unsigned n_empty;
  int unsigned n_max_pending;
  int unsigned n_activity_no_end[2];
  int unsigned n_most_records_beat;
  int unsigned n_most_session_held;
  int unsigned n_four_session;
  int unsigned n_fifth_session;
  int unsigned n_resets;
  int unsigned n_error_at_end;
  int unsigned n_refused;
  int unsigned n_room_exact;
  int unsigned n_commits_at_reset;
  int unsigned n_ts_checked;
  int unsigned n_ts_late;
  int unsigned n_kill_delivered;
  int unsigned n_dups;
  int unsigned n_replays;
  int unsigned n_accept_dup_beats;
  int unsigned n_hidden_beats;
  int unsigned n_hidden_sessions;
  int unsigned n_dup_span_commit;
  int unsigned n_dup_span_kill;
  int unsigned n_replay_errors;
  int unsigned n_cut_set;
  int unsigned n_cut_clear_idle;
  int unsigned n_cut_after_kill;
  int unsigned n_cut_then_commit;
  int unsigned n_dup_three_beats;
  int unsigned phase;

  // ---- Reporting ------------------------------------------------------------

  function automatic void fail(string text);
    errors++;
    if (errors <= max_prints) $display("FAIL: cycle %0d: %s", now, text);
  endfunction

  function automatic string seg_name(seg_info seg);
    string text;
    text = $sformatf("segment %0d (session %0d, conn %0d, term %0d, %0d bytes at %0d, %s",
                     seg.id, seg.session, seg.conn, seg.term, seg.acc_len, seg.first_off,
                     seg.good ? "good" : "bad");
    if (seg.result.error)
      text = {text, $sformatf(", %s framing error at byte %0d", seg.result.error_kind.name(),
                              seg.result.error_index)};
    return {text, ")"};
  endfunction

  // ---- Session connections --------------------------------------------------

  function automatic void session_weights(int unsigned session, venue_stream vs);
    foreach (weights[i]) vs.weight[i] = weights[i];
    if (test_name == "frame_fifo_full_kill" && session == use_sessions[2]) begin
      foreach (vs.weight[i]) vs.weight[i] = 0;
      vs.weight[3] = 1;
    end
    if (test_name == "frame_kill_framing_error") vs.bad_permille = 2;
    if (test_name == "frame_error_split_length") begin
      vs.bad_permille = 30;
      vs.bad_styles   = 4'b1100;
    end
    vs.session_gap = session_gap;
    vs.replay_pct            = replay_pct;
    vs.replay_back_min       = replay_back_min;
    vs.replay_back_max       = replay_back_max;
    vs.replay_ahead_permille = replay_ahead_permille;
  endfunction

  // A clear keeps the sequenced message count and owes a cut mark when it
  // finds a message open. A hardware reset starts from nothing.
  function automatic void open_connection(int unsigned session, bit hard = 1'b0);
    stream[session] = new();
    session_weights(session, stream[session]);
    if (hard || committed[session] == null) committed[session] = new();
    else begin
      committed[session] = committed[session].cleared();
      if (committed[session].cut) n_cut_set++;
      else n_cut_clear_idle++;
    end
    stream[session].seq_base = committed[session].vseq;
    cut_killed[session] = 1'b0;
    rcv_nxt[session]   = 0;
    predicted[session] = 0;
    conn_id[session]++;
    dead[session]      = 1'b0;
    error_kills[session] = 0;
  endfunction

  // ---- Segment length choice ------------------------------------------------

  function automatic int unsigned boundary_len(int unsigned session);
    int unsigned from = predicted[session];
    int unsigned ends[$];
    int unsigned target;
    int          delta;
    int          length;
    stream[session].extend(rng, from + SEG_MAX + 8);
    for (int unsigned offset = from + 1; offset <= from + SEG_MAX; offset++)
      if (stream[session].starts.exists(offset)) ends.push_back(offset);
    if (ends.size() == 0) return rng.range(1, SEG_MAX);
    target = ends[rng.below(ends.size() < 12 ? ends.size() : 12)];
    if (rng.chance(30)) target = ends[rng.below(ends.size())];
    delta  = int'(rng.below(7)) - 3;
    length = int'(target - from) + delta;
    if (length < 1) length = 1;
    if (length > int'(SEG_MAX)) length = SEG_MAX;
    return length;
  endfunction

  // Ends the segment right after the second length byte of the next bad
  // message, where an out-of-range length is first known
  function automatic int unsigned bad_split_len(int unsigned session);
    int unsigned from = predicted[session];
    stream[session].extend(rng, from + SEG_MAX + 8);
    for (int unsigned offset = from; offset + 2 <= from + SEG_MAX; offset++)
      if (stream[session].bad_starts.exists(offset) && offset + 2 > from)
        return offset + 2 - from;
    return boundary_len(session);
  endfunction

  // A segment refused for room is sent again in halves, as a venue
  // retransmission may be cut down
  function automatic int unsigned pick_len(int unsigned session);
    int unsigned length = pick_len_mode(session);
    if (shrink[session] != 0 && length > shrink[session]) length = shrink[session];
    return length;
  endfunction

  function automatic int unsigned pick_len_mode(int unsigned session);
    if (test_name == "frame_error_split_length" && rng.chance(70)) return bad_split_len(session);
    case (len_mode)
      LEN_BYTES:    return rng.chance(70) ? 1 : rng.range(2, 3);
      LEN_FULL:     return rng.chance(85) ? SEG_MAX : boundary_len(session);
      LEN_FIXED:    return fixed_len;
      LEN_SHORT:    return rng.chance(80) ? rng.range(1, 40) : rng.range(41, 300);
      LEN_BOUNDARY: return boundary_len(session);
      default: begin
        case (rng.below(10))
          0, 1, 2: return rng.range(1, 16);
          3, 4:    return rng.range(17, 200);
          5, 6:    return rng.range(201, SEG_MAX);
          default: return boundary_len(session);
        endcase
      end
    endcase
  endfunction

  // ---- Frame planning -------------------------------------------------------

  function automatic bit session_ready_for_plan(int unsigned session);
    return !dead[session] && !clear_wanted[session];
  endfunction

  function automatic int unsigned pick_session();
    int unsigned choice[$];
    foreach (use_sessions[i])
      if (session_ready_for_plan(use_sessions[i])) choice.push_back(use_sessions[i]);
    if (choice.size() == 0) return SESSIONS;
    if (rng.chance(same_session_pct) && session_ready_for_plan(last_session)) begin
      foreach (choice[i]) if (choice[i] == last_session) return last_session;
    end
    return choice[rng.below(choice.size())];
  endfunction

  // Test-specific adjustment of a new plan
  function automatic void shape_plan(frame_plan plan);
    case (test_name)
      "frame_heartbeat_flood": begin
        if (frames_started == frames_total / 2 && phase == 0) begin
          phase = 1;
          foreach (use_sessions[i]) begin
            foreach (weights[k]) stream[use_sessions[i]].weight[k] = 2;
            stream[use_sessions[i]].weight[8] = 0;
          end
          len_mode = LEN_RANDOM;
        end
      end
      "frame_fifo_full_kill": begin
        if (phase == 0 && frames_started >= 24) phase = 1;
        if (frames_started % 3 == 2) plan.session = use_sessions[2];
        else if (plan.session == use_sessions[2]) plan.session = use_sessions[0];
        plan.pay_len = (plan.session == use_sessions[2]) ? SEG_MAX :
            (SEG_MAX / GY_VLEN_REJECT) * GY_VLEN_REJECT;
        if (shrink[plan.session] != 0 && plan.pay_len > shrink[plan.session])
          plan.pay_len = shrink[plan.session];
        plan.good    = 1'b1;
      end
      default: ;
    endcase
  endfunction

  function automatic frame_plan make_plan(longint start, bit lane4);
    frame_plan   plan = new();
    int unsigned header;
    int unsigned offset;
    int unsigned frame_len;
    int unsigned term_pos;
    int unsigned next;
    int unsigned draw;

    plan.start  = start;
    plan.lane4  = lane4;
    plan.vlan = rng.chance(vlan_pct);
    plan.hit    = 1'b1;
    plan.ts.sec  = GY_SEC_W'(rng.next());
    plan.ts.ns   = GY_NS_W'(rng.below(1_000_000_000));
    plan.ts.frac = GY_FRAC_W'(rng.next());

    draw = rng.below(100);
    plan.session = pick_session();
    if (plan.session >= SESSIONS || draw < host_pct) begin
      plan.kind    = KIND_HOST;
      plan.hit     = 1'b0;
      plan.session = rng.below(SESSIONS);
    end else if (draw < host_pct + empty_pct) plan.kind = KIND_EMPTY;
    else plan.kind = KIND_DATA;

    plan.good     = !rng.chance(kill_pct);
    plan.corrupt  = !plan.good && rng.chance(corrupt_pct);
    plan.fcs_drop = rng.chance(50);
    plan.overlap_mode = rng.chance(dup_pct) ? 2 : (rng.chance(overlap_pct) ? 1 : 0);
    plan.pay_len  = 0;
    if (plan.kind == KIND_DATA) plan.pay_len = pick_len(plan.session);
    shape_plan(plan);
    if (plan.kind == KIND_DATA && plan.pay_len == 0) plan.kind = KIND_EMPTY;
    last_session = plan.session;

    header    = plan.vlan ? HDR_TAGGED : HDR_UNTAGGED;
    offset    = plan.lane4 ? 4 : 0;
    frame_len = header + plan.pay_len;
    if (frame_len < FRAME_MIN) frame_len = FRAME_MIN;
    frame_len += FCS_BYTES;
    plan.first_pay = start + 1 + (header + offset) / 8;
    plan.term      = start + 1 + (frame_len + offset) / 8;
    term_pos       = int'(plan.term - start) * 8 + (frame_len + offset) % 8;
    next           = ((term_pos + IFG_MIN + 3) / 4) * 4 + 4 * rng.below(gap_max + 1);
    if (rng.chance(lane4_pct) != (next % 8 == 4)) next += 4;
    next_pos        = start * 8 + longint'(next);
    plan.next_start = next_pos / 8;
    if (plan.kind == KIND_DATA) plans_open[plan.session]++;
    return plan;
  endfunction

  // ---- Frame content --------------------------------------------------------

  function automatic void corrupt_bytes(int unsigned session, int unsigned base,
                                        ref byte unsigned data[$], input int unsigned skip);
    int unsigned heads[$];
    int unsigned count = rng.range(1, 3);
    for (int unsigned i = skip; i < data.size(); i++)
      if (stream[session].starts.exists(base + i)) heads.push_back(i);
    repeat (count) begin
      int unsigned index;
      byte unsigned value;
      if (heads.size() != 0 && rng.chance(80))
        index = heads[rng.below(heads.size())] + rng.below(3);
      else index = rng.range(skip, data.size() - 1);
      if (index >= data.size()) index = data.size() - 1;
      do value = rng.octet(); while (value == data[index]);
      data[index] = value;
    end
  endfunction

  function automatic void build_content(frame_plan plan);
    int unsigned   session = plan.session;
    int unsigned   header  = plan.vlan ? HDR_TAGGED : HDR_UNTAGGED;
    int unsigned   offset  = plan.lane4 ? 4 : 0;
    int unsigned   overlap = 0;
    int unsigned   base;
    byte unsigned  payload[$];
    byte unsigned  accepted[$];
    seg_info       seg;
    ref_state      work;
    longint        cycle_of[$];
    int unsigned   lane_of[$];
    int            beat;
    int unsigned   note_index;

    plan.built = 1'b1;
    plans_open[session]--;
    if (seg_open[session]) fail($sformatf("session %0d content built while unresolved", session));

    // A session stopped by a framing error gets nothing until its clear
    if (dead[session]) return;

    // Sequence range and trim
    if (plan.overlap_mode == 2 && rcv_nxt[session] >= plan.pay_len) overlap = plan.pay_len;
    else if (plan.overlap_mode != 0 && rcv_nxt[session] > 0 && plan.pay_len > 1) begin
      int unsigned most = plan.pay_len - 1;
      if (most > rcv_nxt[session]) most = rcv_nxt[session];
      overlap = rng.range(1, most);
    end
    if (overlap == plan.pay_len) n_dup++;
    else if (overlap != 0) n_overlap++;
    base = rcv_nxt[session] - overlap;
    stream[session].extend(rng, base + plan.pay_len + 8);
    for (int unsigned i = 0; i < plan.pay_len; i++)
      payload.push_back(stream[session].bytes[base+i]);
    if (plan.corrupt && overlap < plan.pay_len) corrupt_bytes(session, base, payload, overlap);
    for (int unsigned i = overlap; i < plan.pay_len; i++) accepted.push_back(payload[i]);

    // Lane placement of every payload byte
    for (int unsigned i = 0; i < plan.pay_len; i++) begin
      cycle_of.push_back(plan.start + 1 + (header + i + offset) / 8);
      lane_of.push_back((header + i + offset) % 8);
    end
    beat = -1;
    for (int unsigned i = overlap; i < plan.pay_len; i++) begin
      if (beat < 0 || plan.beat_cycle[beat] != cycle_of[i] + BEAT_DELAY) begin
        plan.beat_cycle.push_back(cycle_of[i] + BEAT_DELAY);
        plan.beat_keep.push_back('0);
        plan.beat_data.push_back(rng.next());
        beat++;
      end
      plan.beat_keep[beat][lane_of[i]] = 1'b1;
      plan.beat_data[beat][8*lane_of[i]+:8] = payload[i];
    end
    if (accepted.size() == 0) return;

    // Reference deframer on a copy of the committed state
    seg = new();
    seg.id        = seg_serial++;
    seg.session   = session;
    seg.conn      = conn_id[session];
    seg.good      = plan.good;
    seg.term      = plan.term;
    seg.acc_len   = accepted.size();
    seg.first_off = rcv_nxt[session];
    seg.tail_gap  = int'(plan.term - cycle_of[plan.pay_len-1]);
    work          = committed[session].copy();
    seg.result    = deframe(work, accepted, session, conn_id[session], seg.id);
    seg.end_state = work;
    seg.cut       = committed[session].cut;
    seg.ts        = plan.ts;
    // The port's stamp moves on to the next frame two cycles after its start
    // character, and a first beat from then on is a late one
    seg.ts_late   = plan.beat_cycle[0] >= plan.next_start + TS_DELAY;
    seg.pending_at_start = (popped_records > committed_records) ? 0 :
                           int'(committed_records - popped_records);
    seg.pending_session = (popped_session_records > committed_session_records) ? 0 :
                          int'(committed_session_records - popped_session_records);
    foreach (seg.result.records[i]) seg.result.records[i].term = plan.term;

    // Test-specific verdict on the content
    if (test_name == "frame_kill_framing_error" && seg.result.error && plan.good &&
        error_kills[session] < 1) begin
      plan.good = 1'b0;
      seg.good  = 1'b0;
      error_kills[session]++;
    end

    // gy_tcprx accepts a segment only when the most records its payload
    // length can make fit the room, less the entries of the payload beats of
    // the last four cycles whose records may not be counted yet.
    if (room_check) begin
      int unsigned ses_new  = session_records(seg);
      int unsigned app_new  = seg.result.records.size() - ses_new;
      int unsigned app_need = (plan.pay_len + GY_VLEN_REJECT - 1) / GY_VLEN_REJECT;
      int unsigned ses_need = (plan.pay_len + GY_VLEN_LOGOUT - 1) / GY_VLEN_LOGOUT;
      int unsigned recent   = 0;
      int          app_free;
      int          ses_free;
      if (ses_need > SESSION_ENDS_MAX) ses_need = SESSION_ENDS_MAX;
      foreach (beat_history[i])
        if (beat_history[i] + ROOM_BEAT_CYCLES >= now && beat_history[i] < now) recent++;
      app_free = int'(frame_tcprx_room.app) - int'(recent);
      ses_free = int'(frame_tcprx_room.ses) - int'(ROOM_SES_PER_BEAT * recent);
      if (int'(app_need) > app_free || int'(ses_need) > ses_free) begin
        if (debug)
          $display("DBG refused %s need app %0d session %0d, room %0d/%0d less %0d beats",
                   seg_name(seg), app_need, ses_need, frame_tcprx_room.app,
                   frame_tcprx_room.ses, recent);
        plan.beat_cycle.delete();
        plan.beat_keep.delete();
        plan.beat_data.delete();
        shrink[session] = (plan.pay_len > 1) ? plan.pay_len / 2 : 1;
        // The record-FIFO test fills the free application room with rejects
        if (test_name == "frame_fifo_full_kill")
          shrink[session] = (app_free > 0) ? app_free * GY_VLEN_REJECT : 1;
        n_refused++;
        return;
      end
      if (debug)
        $display("DBG accepted %s app %0d need %0d free %0d, session %0d need %0d free %0d, held %0d/%0d",
                 seg_name(seg), app_new, app_need, app_free, ses_new, ses_need, ses_free,
                 seg.pending_at_start - seg.pending_session, seg.pending_session);
      if (int'(app_new) == app_free && app_new != 0) n_room_exact++;
      shrink[session] = 0;
    end

    note_index     = 0;
    seg.error_beat = -1;
    foreach (plan.beat_cycle[b]) begin
      logic [7:0]  starts   = '0;
      logic [7:0]  finishes = '0;
      logic [7:0]  checked  = '0;
      logic [7:0]  deliver  = '0;
      logic [7:0]  hidden   = '0;
      logic [23:0] types    = '0;
      int unsigned count    = 0;
      int unsigned record_ends = 0;
      bit          accept_end = 1'b0;
      bit          dup_start  = 1'b0;
      for (int lane = 0; lane < 8; lane++) begin
        if (plan.beat_keep[b][lane]) begin
          byte_note_t note = seg.result.notes[note_index];
          if (int'(note_index) == seg.result.error_index) seg.error_beat = b;
          note_index++;
          checked[lane]  = note.checked;
          deliver[lane]  = note.deliver;
          hidden[lane]   = note.hidden;
          starts[lane]   = note.start;
          finishes[lane] = note.finish;
          if (note.ends) begin
            if (count < 3) types[8*count+:8] = note.kind;
            count++;
            if (note.kind != 8'h48 && note.kind != 8'h42 && note.kind != 8'h00) record_ends++;
            if (note.kind == 8'h41) accept_end = 1'b1;
          end
          if (note.hidden_start && accept_end) dup_start = 1'b1;
        end
      end
      if (dup_start) seg.result.accept_dup_beats++;
      if (hidden != 0 && deliver == 0) n_hidden_beats++;
      if (count == 3 && types[7:0] == 8'h00) n_dup_three_beats++;
      if (count > 3) fail($sformatf("reference found %0d ends in one beat", count));
      if (record_ends > seg.most_records_beat) seg.most_records_beat = record_ends;
      if (count == 3) begin
        n_three_end_beats++;
        if (types[7:0] != types[15:8] || types[15:8] != types[23:16]) n_mixed_three++;
      end
      seg.out_cycle.push_back(plan.beat_cycle[b] + STREAM_DELAY - BEAT_DELAY);
      seg.keep.push_back(plan.beat_keep[b]);
      seg.data.push_back(plan.beat_data[b]);
      seg.mark_start.push_back(starts);
      seg.mark_end.push_back(finishes);
      seg.checked.push_back(checked);
      seg.deliver.push_back(deliver);
      seg.hidden.push_back(hidden);
      seg.end_types.push_back(types);
      seg.end_count.push_back(count);
      expected_out[seg.out_cycle[b]]  = seg;
      expected_beat[seg.out_cycle[b]] = b;
    end
    seg.first_out = seg.out_cycle[0];
    if (debug) begin
      $display("DBG %s records %0d", seg_name(seg), seg.result.records.size());
      foreach (seg.out_cycle[b])
        $display("DBG   out %0d keep %08b deliver %08b hidden %08b checked %08b start %08b end %08b types %06h data %016h",
                 seg.out_cycle[b], seg.keep[b], seg.deliver[b], seg.hidden[b], seg.checked[b],
                 seg.mark_start[b], seg.mark_end[b], seg.end_types[b], seg.data[b]);
    end

    plan.seg = seg;
    seg_open[session] = 1'b1;
    mark_queue.push_back(seg);
    unresolved.push_back(seg);
    predicted[session] = rcv_nxt[session] + (plan.good ? seg.acc_len : 0);
    n_segments++;
  endfunction

  // ---- Driver ---------------------------------------------------------------

  function automatic gy_rx_verdict_t make_verdict(frame_plan plan);
    gy_rx_verdict_t verdict;
    verdict              = '0;
    verdict.valid        = 1'b1;
    verdict.good         = plan.good;
    verdict.hit          = plan.hit;
    verdict.session      = gy_sess_t'(plan.session);
    verdict.drop         = GY_RXDROP_NONE;
    verdict.host         = plan.hit ? GY_HOST_NONE : GY_HOST_UNMATCHED;
    if (!plan.good) begin
      if (plan.fcs_drop) verdict.drop = GY_RXDROP_FCS;
      else verdict.tcp_csum_bad = 1'b1;
    end
    return verdict;
  endfunction

  // A clear is sent only while the session has no frame in flight, and its
  // next payload beat comes at least ten cycles later
  function automatic void issue_clears(ref logic valid, ref gy_sess_t session);
    foreach (use_sessions[i]) begin
      int unsigned s = use_sessions[i];
      if (clear_wanted[s] && plans_open[s] == 0 && !seg_open[s] && !valid) begin
        bit busy = 1'b0;
        foreach (plans[p]) if (plans[p].kind == KIND_DATA && plans[p].session == s) busy = 1'b1;
        if (!busy) begin
          valid           = 1'b1;
          session         = gy_sess_t'(s);
          clear_wanted[s] = 1'b0;
          clear_cycle[s]  = now;
          open_connection(s);
          n_clears++;
        end
      end
    end
  endfunction

  // The header is parsed in the cycle after the last header byte is on the
  // wire, which is the cycle after the first payload byte of a frame without
  // options
  function automatic longint hdr_cycle(frame_plan plan);
    int unsigned header = plan.vlan ? HDR_TAGGED : HDR_UNTAGGED;
    int unsigned offset = plan.lane4 ? 4 : 0;
    return plan.start + 2 + (header + offset) / 8;
  endfunction

  task automatic drive(longint n);
    gy_acc_beat_t   beat;
    gy_rx_verdict_t verdict;
    logic           clear_valid;
    gy_sess_t       clear_session;
    logic           hdr_valid;
    int             done[$];

    // Idle fields carry random values
    beat          = '0;
    beat.session  = gy_sess_t'(rng.next());
    beat.first    = rng.chance(50);
    beat.last     = rng.chance(50);
    beat.keep     = rng.octet();
    beat.data     = rng.next();
    verdict       = '0;
    verdict.good  = rng.chance(50);
    verdict.hit   = rng.chance(50);
    verdict.session = gy_sess_t'(rng.next());
    clear_valid   = 1'b0;
    clear_session = gy_sess_t'(rng.next());
    hdr_valid     = 1'b0;

    // New frame
    if (!draining && frames_started < frames_total && n * 8 >= next_pos) begin
      frame_plan plan = make_plan(next_pos / 8, next_pos % 8 == 4);
      plans.push_back(plan);
      frames_started++;
      // The first frame after a reset started before the clock process resumed
      if (plan.start + TS_DELAY < n) ts_level = plan.ts;
      if (hdr_cycle(plan) < n) hdr_valid = 1'b1;
    end

    foreach (plans[p]) begin
      frame_plan plan = plans[p];
      if (n == plan.start + TS_DELAY) ts_level = plan.ts;
      if (n == hdr_cycle(plan)) hdr_valid = 1'b1;
      if (plan.kind == KIND_DATA && !plan.built && n == plan.first_pay + BEAT_DELAY)
        build_content(plan);
      if (plan.built) begin
        foreach (plan.beat_cycle[b]) begin
          if (plan.beat_cycle[b] == n) begin
            beat.valid   = 1'b1;
            beat.session = gy_sess_t'(plan.session);
            beat.first   = (b == 0);
            beat.last    = (b == plan.beat_cycle.size() - 1);
            beat.keep    = plan.beat_keep[b];
            beat.data    = plan.beat_data[b];
          end
        end
      end
      if (n == plan.term + COMMIT_DELAY) begin
        verdict = make_verdict(plan);
        done.push_back(p);
        if (plan.kind == KIND_EMPTY) n_empty++;
      end
    end
    foreach (done[i]) plans.delete(done[done.size()-1-i]);

    issue_clears(clear_valid, clear_session);

    if (beat.valid) beat_history.push_back(n);
    while (beat_history.size() != 0 && beat_history[0] + 2 * ROOM_BEAT_CYCLES < n)
      void'(beat_history.pop_front());

    tcprx_frame_beat          <= beat;
    rxparse_verdict           <= verdict;
    tcprx_frame_clear_valid   <= clear_valid;
    tcprx_frame_clear_session <= clear_session;
    rxparse_frame_hdr_valid   <= hdr_valid;
    time_frame_rx_ts          <= ts_level;
  endtask

  // ---- Record ready ---------------------------------------------------------

  task automatic drive_ready();
    bit session_ready;
    bit ordtab_ready;
    if (burst_left != 0) burst_left--;
    else if (rng.below(1000) < ready_burst_pct) begin
      burst_left   = rng.range(1, 300);
      hold_session = session_holds && rng.chance(50);
      hold_ordtab  = rng.chance(70);
    end else begin
      hold_session = 1'b0;
      hold_ordtab  = 1'b0;
    end
    session_ready = rng.chance(ready_session_pct) && !hold_session;
    ordtab_ready  = rng.chance(ready_ordtab_pct) && !hold_ordtab;
    case (test_name)
      "frame_heartbeat_flood": if (phase == 0) begin
        session_ready = 1'b0;
        ordtab_ready  = 1'b0;
      end
      "frame_fifo_full_kill": if (phase == 0) ordtab_ready = 1'b0;
      default: ;
    endcase
    if (draining) begin
      session_ready = 1'b1;
      ordtab_ready  = 1'b1;
    end
    session_frame_rec_ready <= session_ready;
    ordtab_frame_rec_ready  <= ordtab_ready;
  endtask

  // ---- Stream monitor -------------------------------------------------------

  function automatic void take_mark(seg_info seg, longint m, bit on_data);
    if (dec_tuser.commit == dec_tuser.kill) begin
      fail($sformatf("%s: TLAST with commit %0b and kill %0b", seg_name(seg), dec_tuser.commit,
                     dec_tuser.kill));
    end
    seg.mark_seen    = 1'b1;
    seg.mark_commit  = dec_tuser.commit;
    seg.mark_on_data = on_data;
    seg.mark_cycle   = m;
    if (mark_queue.size() != 0 && mark_queue[0] == seg) void'(mark_queue.pop_front());
    else fail($sformatf("%s: mark out of order", seg_name(seg)));
    if (on_data) n_mark_data++;
    else n_mark_null++;
  endfunction

  // Beats that deliver nothing past a framing error are not sent, so the mark
  // may follow the last beat that delivers a byte.
  function automatic bit rest_optional(seg_info seg, int unsigned from);
    for (int unsigned b = from; b < seg.out_cycle.size(); b++)
      if (present(seg, b)) return 1'b0;
    return 1'b1;
  endfunction

  // A beat is sent when it delivers a byte or holds a duplicate's byte
  function automatic bit present(seg_info seg, int unsigned b);
    return (seg.deliver[b] | seg.hidden[b]) != 0;
  endfunction

  // frame_err is set from the transfer covering the error lane on, and on the
  // transfer that carries the mark
  function automatic void check_error_flag(seg_info seg, int b, bit mark, string what);
    bit want = seg.result.error && (mark || b >= seg.error_beat);
    if (dec_tuser.frame_err) seg.error_flag_seen = 1'b1;
    if (dec_tuser.frame_err != want)
      fail($sformatf("%s: %s frame_err %0b, expected %0b (error beat %0d)", seg_name(seg), what,
                     dec_tuser.frame_err, want, seg.error_beat));
  endfunction

  function automatic void check_user(seg_info seg, int unsigned b);
    logic [7:0] keep = seg.deliver[b];
    if (dec_tuser.session != gy_sess_t'(seg.session))
      fail($sformatf("%s: beat %0d TUSER session %0d", seg_name(seg), b, dec_tuser.session));
    if (dec_tuser.seg_first != (b == 0))
      fail($sformatf("%s: beat %0d seg_first %0b", seg_name(seg), b, dec_tuser.seg_first));
    if (dec_tuser.cut != (b == 0 && seg.cut))
      fail($sformatf("%s: beat %0d cut %0b, expected %0b", seg_name(seg), b, dec_tuser.cut,
                     b == 0 && seg.cut));
    if (dec_tuser.drained) fail($sformatf("%s: beat %0d drained set", seg_name(seg), b));
    if ((dec_tuser.msg_start & seg.checked[b]) != seg.mark_start[b] ||
        (dec_tuser.msg_start & ~keep) != 0)
      fail($sformatf("%s: beat %0d msg_start %08b, expected %08b (checked lanes %08b)",
                     seg_name(seg), b, dec_tuser.msg_start, seg.mark_start[b], seg.checked[b]));
    if ((dec_tuser.msg_end & seg.checked[b]) != seg.mark_end[b] || (dec_tuser.msg_end & ~keep) != 0)
      fail($sformatf("%s: beat %0d msg_end %08b, expected %08b (checked lanes %08b)",
                     seg_name(seg), b, dec_tuser.msg_end, seg.mark_end[b], seg.checked[b]));
    for (int k = 0; k < 3; k++) begin
      if (k < int'(seg.end_count[b]) && dec_tuser.end_type[k] != seg.end_types[b][8*k+:8])
        fail($sformatf("%s: beat %0d end_type[%0d] %02h, expected %02h", seg_name(seg), b, k,
                       dec_tuser.end_type[k], seg.end_types[b][8*k+:8]));
    end
    if (b == 0) begin
      n_ts_checked++;
      if (seg.ts_late) n_ts_late++;
      if (dec_tuser.ts != seg.ts)
        fail($sformatf("%s: ts %h, expected %h", seg_name(seg), dec_tuser.ts, seg.ts));
    end
    check_error_flag(seg, b, dec_tlast, $sformatf("beat %0d", b));
  endfunction

  function automatic void check_null_mark(seg_info seg);
    if (dec_tkeep != 0 || !dec_tlast) begin
      fail($sformatf("%s: extra transfer keep %02h last %0b", seg_name(seg), dec_tkeep, dec_tlast));
      return;
    end
    if (dec_tuser.session != gy_sess_t'(seg.session))
      fail($sformatf("%s: null mark session %0d", seg_name(seg), dec_tuser.session));
    // A null mark is the first transfer when every data beat was withheld
    if (dec_tuser.msg_start != 0 || dec_tuser.msg_end != 0 || dec_tuser.drained ||
        dec_tuser.seg_first != (seg.delivered == 0) ||
        dec_tuser.cut != (seg.delivered == 0 && seg.cut))
      fail($sformatf("%s: null mark with msg_start %02h msg_end %02h drained %0b seg_first %0b cut %0b",
                     seg_name(seg), dec_tuser.msg_start, dec_tuser.msg_end, dec_tuser.drained,
                     dec_tuser.seg_first, dec_tuser.cut));
    check_error_flag(seg, seg.out_cycle.size(), 1'b1, "null mark");
  endfunction

  function automatic void check_transfer(longint m);
    if (debug && dec_tvalid)
      $display("DBG seen %0d keep %08b last %0b session %0d first %0b start %08b end %08b types %06h commit %0b kill %0b err %0b data %016h",
               m, dec_tkeep, dec_tlast, dec_tuser.session, dec_tuser.seg_first, dec_tuser.msg_start,
               dec_tuser.msg_end, dec_tuser.end_type, dec_tuser.commit, dec_tuser.kill,
               dec_tuser.frame_err, dec_tdata);
    if (debug && frame_session_commit.valid)
      $display("DBG summary %0d session %0d activity %0b seq_count %0d frame_err %0b", m,
               frame_session_commit.session, frame_session_commit.activity,
               frame_session_commit.seq_count, frame_session_commit.frame_err);

    if (expected_out.exists(m)) begin
      seg_info     seg      = expected_out[m];
      int unsigned b        = expected_beat[m];
      bit          optional = !present(seg, b);
      expected_out.delete(m);
      expected_beat.delete(m);

      // Nothing may follow the mark
      if (seg.mark_seen) begin
        if (dec_tvalid) fail($sformatf("%s: beat %0d after the mark", seg_name(seg), b));
        seg.skipped++;
        return;
      end
      if (!dec_tvalid || (dec_tkeep == 0 && optional)) begin
        if (!optional) begin
          fail($sformatf("%s: beat %0d missing on the stream", seg_name(seg), b));
          return;
        end
        seg.skipped++;
        if (dec_tvalid) begin
          check_null_mark(seg);
          take_mark(seg, m, 1'b0);
        end
        return;
      end

      seg.delivered++;
      if (dec_tkeep != seg.deliver[b])
        fail($sformatf("%s: beat %0d TKEEP %02h, expected %02h (sent lanes %02h)", seg_name(seg), b,
                       dec_tkeep, seg.deliver[b], seg.keep[b]));
      for (int lane = 0; lane < 8; lane++) begin
        if (dec_tkeep[lane] && seg.deliver[b][lane] &&
            dec_tdata[8*lane+:8] != seg.data[b][8*lane+:8]) begin
          fail($sformatf("%s: beat %0d lane %0d data %02h, expected %02h", seg_name(seg), b, lane,
                         dec_tdata[8*lane+:8], seg.data[b][8*lane+:8]));
        end
      end
      check_user(seg, b);
      if (dec_tlast) begin
        if (b + 1 != seg.out_cycle.size() && !rest_optional(seg, b + 1))
          fail($sformatf("%s: TLAST on beat %0d of %0d", seg_name(seg), b, seg.out_cycle.size()));
        take_mark(seg, m, 1'b1);
      end else if (dec_tuser.commit || dec_tuser.kill) begin
        fail($sformatf("%s: beat %0d commit or kill without TLAST", seg_name(seg), b));
      end
    end else if (dec_tvalid) begin
      seg_info seg;
      if (mark_queue.size() == 0) begin
        fail($sformatf("transfer with no segment open: keep %02h last %0b session %0d", dec_tkeep,
                       dec_tlast, dec_tuser.session));
        return;
      end
      seg = mark_queue[0];
      if (m < seg.first_out ||
          (seg.delivered + seg.skipped != seg.out_cycle.size() &&
           !rest_optional(seg, seg.delivered + seg.skipped))) begin
        fail($sformatf("%s: transfer before the last data beat (keep %02h)", seg_name(seg),
                       dec_tkeep));
        return;
      end
      check_null_mark(seg);
      take_mark(seg, m, 1'b0);
    end
  endfunction

  // ---- Commit summary -------------------------------------------------------

  function automatic void check_summary(longint m);
    bit found = 1'b0;
    if (!frame_session_commit.valid) return;
    foreach (unresolved[i]) begin
      seg_info seg = unresolved[i];
      if (!found && !seg.summary_seen && frame_session_commit.session == gy_sess_t'(seg.session) &&
          m >= seg.term + COMMIT_DELAY && m <= seg.term + SUMMARY_LIMIT) begin
        found            = 1'b1;
        seg.summary_seen = 1'b1;
        seg.summary      = frame_session_commit;
      end
    end
    if (!found)
      fail($sformatf("frame_session_commit for session %0d matches no segment in its window",
                     frame_session_commit.session));
  endfunction

  // ---- Records --------------------------------------------------------------

  function automatic void check_record(exp_rec_t want, gy_vrec_t seen, longint seen_cycle,
                                       string port);
    string where = $sformatf("%s record of segment %0d (session %0d conn %0d)", port,
                             want.segment, want.rec.session, want.conn);
    bit bad = 1'b0;
    if (seen.session != want.rec.session || seen.kind != want.rec.kind) bad = 1'b1;
    if (want.check_clid && seen.clid != want.rec.clid) bad = 1'b1;
    if (want.check_leaves && seen.leaves != want.rec.leaves) bad = 1'b1;
    if (want.check_fill_qty && seen.fill_qty != want.rec.fill_qty) bad = 1'b1;
    if (want.check_fill_price && seen.fill_price != want.rec.fill_price) bad = 1'b1;
    if (want.check_reason && seen.reason != want.rec.reason) bad = 1'b1;
    if (want.check_vseq && seen.vseq != want.rec.vseq) bad = 1'b1;
    if (bad) begin
      fail($sformatf("%s: seen %s session %0d clid %h leaves %0d qty %0d price %h vseq %0d reason %02h, expected %s clid %h leaves %0d qty %0d price %h vseq %0d reason %02h",
                     where, seen.kind.name(), seen.session, seen.clid, seen.leaves, seen.fill_qty,
                     seen.fill_price, seen.vseq, seen.reason, want.rec.kind.name(),
                     want.rec.clid, want.rec.leaves, want.rec.fill_qty,
                     want.rec.fill_price, want.rec.vseq, want.rec.reason));
    end
    if (seen_cycle < want.term + COMMIT_DELAY)
      fail($sformatf("%s: released in cycle %0d before the commit cycle %0d", where, seen_cycle,
                     want.term + COMMIT_DELAY));
  endfunction

  // Records follow valid and ready, with a waiting record held unchanged
  function automatic void watch_records(longint m);
    if (prev_session_valid && !prev_session_ready &&
        (!frame_session_rec_valid || frame_session_rec != prev_session_rec))
      fail("session record dropped or changed while not ready");
    if (prev_ordtab_valid && !prev_ordtab_ready &&
        (!frame_ordtab_rec_valid || frame_ordtab_rec != prev_ordtab_rec))
      fail("order-table record dropped or changed while not ready");
    prev_session_valid = frame_session_rec_valid;
    prev_session_ready = session_frame_rec_ready;
    prev_session_rec   = frame_session_rec;
    prev_ordtab_valid  = frame_ordtab_rec_valid;
    prev_ordtab_ready  = ordtab_frame_rec_ready;
    prev_ordtab_rec    = frame_ordtab_rec;

    if (frame_session_rec_valid && session_frame_rec_ready) begin
      obs_session_q.push_back(frame_session_rec);
      obs_session_cycle.push_back(m);
      popped_records++;
      popped_session_records++;
    end
    if (frame_ordtab_rec_valid && ordtab_frame_rec_ready) begin
      obs_ordtab_q.push_back(frame_ordtab_rec);
      obs_ordtab_cycle.push_back(m);
      popped_records++;
    end
    while (exp_session_q.size() != 0 && obs_session_q.size() != 0) begin
      check_record(exp_session_q.pop_front(), obs_session_q.pop_front(),
                   obs_session_cycle.pop_front(), "session");
      n_records++;
    end
    while (exp_ordtab_q.size() != 0 && obs_ordtab_q.size() != 0) begin
      check_record(exp_ordtab_q.pop_front(), obs_ordtab_q.pop_front(), obs_ordtab_cycle.pop_front(),
                   "order-table");
      n_records++;
    end
    // A record with nothing committed to match is early or from a killed frame
    foreach (obs_session_cycle[i])
      if (obs_session_cycle[i] + 2 * MARK_LIMIT < m && exp_session_q.size() == 0) begin
        fail($sformatf("session record kind %s clid %h seen in cycle %0d with no committed record",
                       obs_session_q[i].kind.name(), obs_session_q[i].clid, obs_session_cycle[i]));
        obs_session_q.delete(i);
        obs_session_cycle.delete(i);
        break;
      end
    foreach (obs_ordtab_cycle[i])
      if (obs_ordtab_cycle[i] + 2 * MARK_LIMIT < m && exp_ordtab_q.size() == 0) begin
        fail($sformatf("order-table record kind %s clid %h seen in cycle %0d with no committed record",
                       obs_ordtab_q[i].kind.name(), obs_ordtab_q[i].clid, obs_ordtab_cycle[i]));
        obs_ordtab_q.delete(i);
        obs_ordtab_cycle.delete(i);
        break;
      end
  endfunction

  function automatic int unsigned session_records(seg_info seg);
    int unsigned count = 0;
    foreach (seg.result.records[i]) if (seg.result.records[i].to_session) count++;
    return count;
  endfunction

  // ---- Resolution at the mark deadline --------------------------------------

  function automatic void resolve(seg_info seg);
    bit commit;
    int unsigned held = seg.pending_at_start + seg.result.records.size();
    int unsigned s    = seg.session;

    if (!seg.mark_seen) begin
      fail($sformatf("%s: no commit or kill mark by cycle %0d", seg_name(seg),
                     seg.term + MARK_LIMIT));
      commit = seg.good;
      foreach (mark_queue[i]) if (mark_queue[i] == seg) begin
        mark_queue.delete(i);
        break;
      end
    end else begin
      commit = seg.mark_commit;
    end
    if (seg.delivered + seg.skipped != seg.out_cycle.size())
      fail($sformatf("%s: %0d of %0d beats delivered", seg_name(seg), seg.delivered,
                     seg.out_cycle.size()));

    if (!seg.good && commit) fail($sformatf("%s: bad verdict committed", seg_name(seg)));
    if (seg.good && !commit) begin
      if (room_check) begin
        fail($sformatf("%s: good verdict killed although its %0d records (%0d session) fit the room",
                       seg_name(seg), seg.result.records.size(), session_records(seg)));
      end else if (seg.result.records.size() != 0 && held > FIFO_LOW) begin
        n_fifo_kills++;
      end else begin
        fail($sformatf("%s: good verdict killed with %0d records held and %0d new (session %0d held, %0d new; at most %0d ending in one beat)",
                       seg_name(seg), seg.pending_at_start, seg.result.records.size(),
                       seg.pending_session, session_records(seg), seg.most_records_beat));
      end
    end
    if (seg.good && commit && held > FIFO_HIGH)
      fail($sformatf("%s: committed with %0d records held and %0d new", seg_name(seg),
                     seg.pending_at_start, seg.result.records.size()));
    if (held > n_max_pending && commit) n_max_pending = held;
    if (commit && seg.most_records_beat > n_most_records_beat)
      n_most_records_beat = seg.most_records_beat;
    if (commit && seg.pending_session + session_records(seg) > n_most_session_held)
      n_most_session_held = seg.pending_session + session_records(seg);

    // Commit summary
    if (commit) begin
      if (!seg.summary_seen) fail($sformatf("%s: no frame_session_commit by cycle %0d",
                                            seg_name(seg), seg.term + SUMMARY_LIMIT));
      // The activity flag must be set when a message ended. Its value for a
      // segment without a message end is not stated, so it is not compared.
      else if ((seg.result.ends != 0 && !seg.summary.activity) ||
               seg.summary.seq_count != 8'(seg.result.seq_count) ||
               seg.summary.frame_err != seg.result.error)
        fail($sformatf("%s: summary activity %0b seq_count %0d frame_err %0b, expected %s %0d %0b",
                       seg_name(seg), seg.summary.activity, seg.summary.seq_count,
                       seg.summary.frame_err, string'(seg.result.ends != 0 ? "1" : "any"),
                       8'(seg.result.seq_count), seg.result.error));
      if (seg.summary_seen && seg.result.ends == 0) begin
        if (seg.summary.activity) n_activity_no_end[1]++;
        else n_activity_no_end[0]++;
      end
      if (seg.result.error && !seg.error_flag_seen)
        fail($sformatf("%s: framing error committed without frame_err on the stream",
                       seg_name(seg)));
    end else if (seg.summary_seen) begin
      fail($sformatf("%s: frame_session_commit for a killed segment (frame_err %0b)", seg_name(seg),
                     seg.summary.frame_err));
    end

    if (debug)
      $display("DBG resolve %s %s held %0d new %0d session held %0d new %0d", seg_name(seg),
               commit ? "commit" : "kill", seg.pending_at_start, seg.result.records.size(),
               seg.pending_session, session_records(seg));

    // Replay and cut statistics
    if (commit) begin
      n_dups             += seg.result.dups;
      n_replays          += seg.result.replays;
      n_accept_dup_beats += seg.result.accept_dup_beats;
      n_hidden_sessions  += seg.result.hidden_sessions;
      if (seg.result.dup_at_end != 0 && !seg.result.error) n_dup_span_commit++;
      if (seg.result.error && seg.result.error_kind == ERR_REPLAY) n_replay_errors++;
      if (seg.cut) begin
        n_cut_then_commit++;
        if (cut_killed[s]) n_cut_after_kill++;
      end
    end else begin
      if (seg.result.dups != 0 || seg.result.dup_at_end != 0) n_dup_span_kill++;
      if (seg.cut) cut_killed[s] = 1'b1;
    end

    // Model update
    if (commit) begin
      committed[s] = seg.end_state;
      rcv_nxt[s] += seg.acc_len;
      foreach (seg.result.records[i]) begin
        if (seg.result.records[i].to_session) begin
          exp_session_q.push_back(seg.result.records[i]);
          committed_session_records++;
        end
        else exp_ordtab_q.push_back(seg.result.records[i]);
      end
      committed_records += seg.result.records.size();
      n_commits++;
      if (session_records(seg) == SESSION_ENDS_MAX) n_four_session++;
      n_split3 += seg.result.header_split3;
      n_end_pos1 += seg.result.end_pos1;
      n_end_pos2 += seg.result.end_pos2;
      n_bulletin_spans += seg.result.bulletin_spans;
      if (seg.result.error) begin
        n_error_commits++;
        if (seg.result.error_kind == ERR_LENGTH &&
            seg.result.error_index == int'(seg.acc_len) - 1)
          n_error_at_end++;
        if (seg.result.error_kind == ERR_SESSION) n_fifth_session++;
        dead[s] = 1'b1;
        clear_wanted[s] = 1'b1;
      end else if (seg.acc_len >= 1400 && seg.result.records.size() == 0 &&
                   seg.result.seq_count == 0) begin
        n_hb_full++;
      end
    end else begin
      n_kills++;
      n_kill_delivered++;
      if (seg.result.error) n_error_kills++;
    end
    n_tail_gap[seg.tail_gap > 3 ? 3 : seg.tail_gap]++;
    predicted[s] = rcv_nxt[s];
    seg_open[s]  = 1'b0;
    if (!dead[s] && !clear_wanted[s] && restart_permille != 0 && rng.below(1000) < restart_permille)
      clear_wanted[s] = 1'b1;
  endfunction

  // The room never counts more free entries than the records held allow,
  // with one entry of slack for each output register
  function automatic void check_room();
    longint held_ses = longint'(committed_session_records) - longint'(popped_session_records);
    longint held_app = longint'(committed_records - committed_session_records) -
                       longint'(popped_records - popped_session_records);
    if (frame_tcprx_room.app > GY_FRAME_APP_RECS || frame_tcprx_room.ses > GY_FRAME_SES_RECS ||
        longint'(frame_tcprx_room.app) + held_app > GY_FRAME_APP_RECS + 1 ||
        longint'(frame_tcprx_room.ses) + held_ses > GY_FRAME_SES_RECS + 1)
      fail($sformatf("room app %0d session %0d with %0d and %0d records held",
                     frame_tcprx_room.app, frame_tcprx_room.ses, held_app, held_ses));
  endfunction

  task automatic monitor(longint m);
    int keep_index[$];
    check_summary(m);
    check_transfer(m);
    watch_records(m);
    check_room();
    foreach (unresolved[i]) begin
      if (m >= unresolved[i].term + MARK_LIMIT) resolve(unresolved[i]);
      else keep_index.push_back(i);
    end
    if (keep_index.size() != unresolved.size()) begin
      seg_info rest[$];
      foreach (keep_index[i]) rest.push_back(unresolved[keep_index[i]]);
      unresolved = rest;
    end
  endtask

  // ---- Clock process --------------------------------------------------------

  always @(posedge clk) begin
    if (running) begin
      monitor(now - 1);
      drive(now);
      drive_ready();
      now++;
    end
  end

  // ---- Test settings --------------------------------------------------------

  function automatic void pick_sessions(int unsigned count);
    int unsigned pool[$];
    for (int unsigned s = 0; s < SESSIONS; s++) pool.push_back(s);
    use_sessions.delete();
    // Spread over the whole state RAM, keeping the first and last session
    use_sessions.push_back(0);
    if (count > 1) use_sessions.push_back(SESSIONS - 1);
    pool.delete(SESSIONS - 1);
    pool.delete(0);
    while (use_sessions.size() < count && pool.size() != 0) begin
      int unsigned index = rng.below(pool.size());
      use_sessions.push_back(pool[index]);
      pool.delete(index);
    end
    // Shuffle so that the special roles fall on random sessions
    for (int i = use_sessions.size() - 1; i > 0; i--) begin
      int unsigned j = rng.below(i + 1);
      int unsigned t = use_sessions[i];
      use_sessions[i] = use_sessions[j];
      use_sessions[j] = t;
    end
  endfunction

  function automatic void set_weights(int unsigned accept, int unsigned login_reject,
                                      int unsigned logout, int unsigned heartbeat, int unsigned ack,
                                      int unsigned fill, int unsigned reject,
                                      int unsigned cancel_ack, int unsigned bulletin);
    weights = '{accept, login_reject, logout, heartbeat, ack, fill, reject, cancel_ack, bulletin};
  endfunction

  function automatic void configure();
    frames_total      = 400;
    kill_pct          = 10;
    corrupt_pct       = 50;
    overlap_pct       = 8;
    dup_pct           = 3;
    empty_pct         = 6;
    host_pct          = 3;
    vlan_pct        = 40;
    lane4_pct         = 50;
    restart_permille  = 0;
    gap_max           = 3;
    same_session_pct  = 30;
    len_mode          = LEN_RANDOM;
    fixed_len         = 1;
    ready_session_pct = 80;
    ready_ordtab_pct  = 80;
    ready_burst_pct   = 3;
    session_holds     = 1'b0;
    room_check        = !$test$plusargs("no_room");
    session_gap       = SEG_MAX;
    replay_pct        = 0;
    replay_back_min   = 1;
    replay_back_max   = 4;
    replay_ahead_permille = 0;
    set_weights(1, 1, 1, 4, 4, 3, 2, 2, 1);
    pick_sessions(8);

    if (is_random) begin
      frames_total      = 2500;
      restart_permille  = 5;
      replay_pct        = 25;
      ready_session_pct = rng.range(30, 100);
      ready_ordtab_pct  = rng.range(30, 100);
      ready_burst_pct   = rng.range(0, 8);
      gap_max           = rng.range(0, 6);
      pick_sessions(rng.range(4, 12));
    end else begin
      case (test_name)
        "frame_split_prefix": begin
          frames_total = 4000;
          len_mode     = LEN_BYTES;
          kill_pct     = 15;
          corrupt_pct  = 20;
          overlap_pct  = 10;
          dup_pct      = 2;
          empty_pct    = 2;
          host_pct     = 1;
          set_weights(2, 2, 2, 4, 3, 2, 3, 2, 0);
          pick_sessions(4);
        end
        "frame_three_ends": begin
          frames_total = 1200;
          kill_pct     = 10;
          set_weights(1, 2, 3, 10, 1, 0, 1, 0, 0);
          pick_sessions(5);
        end
        "frame_heartbeat_flood": begin
          frames_total      = 80;
          len_mode          = LEN_FULL;
          kill_pct          = 0;
          overlap_pct       = 0;
          dup_pct           = 0;
          empty_pct         = 0;
          host_pct          = 0;
          gap_max           = 0;
          ready_burst_pct   = 0;
          set_weights(0, 0, 0, 1, 0, 0, 0, 0, 0);
          pick_sessions(4);
        end
        "frame_fifo_full_kill": begin
          frames_total      = 48;
          len_mode          = LEN_FIXED;
          kill_pct          = 0;
          overlap_pct       = 0;
          dup_pct           = 0;
          empty_pct         = 0;
          host_pct          = 0;
          gap_max           = 1;
          same_session_pct  = 0;
          ready_session_pct = 50;
          ready_ordtab_pct  = 60;
          ready_burst_pct   = 0;
          set_weights(0, 0, 0, 0, 0, 0, 1, 0, 0);
          pick_sessions(3);
        end
        "frame_kill_framing_error": begin
          frames_total = 1500;
          kill_pct     = 35;
          corrupt_pct  = 100;
          set_weights(1, 1, 1, 3, 3, 2, 2, 2, 1);
          pick_sessions(6);
        end
        "frame_session_records": begin
          frames_total      = 600;
          kill_pct          = 10;
          session_gap       = 0;
          session_holds     = 1'b1;
          ready_session_pct = 70;
          set_weights(2, 4, 4, 2, 3, 1, 2, 1, 0);
          pick_sessions(4);
        end
        "frame_error_split_length": begin
          frames_total = 600;
          kill_pct     = 5;
          corrupt_pct  = 0;
          len_mode     = LEN_BOUNDARY;
          pick_sessions(4);
        end
        "frame_reset_mid": begin
          frames_total = 1200;
          pick_sessions(6);
        end
        "frame_replay": begin
          frames_total     = 1500;
          restart_permille = 20;
          session_gap      = 200;
          replay_pct       = 100;
          replay_back_min  = 1;
          replay_back_max  = 6;
          set_weights(2, 0, 0, 6, 2, 1, 4, 2, 0);
          pick_sessions(5);
        end
        "frame_replay_bytes": begin
          frames_total     = 4000;
          len_mode         = LEN_BYTES;
          kill_pct         = 20;
          restart_permille = 10;
          session_gap      = 100;
          replay_pct       = 100;
          replay_back_min  = 2;
          replay_back_max  = 8;
          set_weights(2, 1, 1, 4, 2, 1, 3, 2, 0);
          pick_sessions(4);
        end
        "frame_replay_ahead": begin
          frames_total     = 1500;
          restart_permille = 10;
          session_gap      = 300;
          replay_pct       = 50;
          replay_ahead_permille = 300;
          set_weights(3, 0, 0, 4, 2, 1, 3, 2, 0);
          pick_sessions(5);
        end
        "frame_cut": begin
          frames_total     = 2000;
          kill_pct         = 25;
          restart_permille = 150;
          replay_pct       = 30;
          set_weights(1, 1, 1, 3, 3, 2, 2, 2, 1);
          pick_sessions(6);
        end
        "frame_stamp_late": begin
          frames_total     = 3000;
          len_mode         = LEN_SHORT;
          overlap_pct      = 70;
          dup_pct          = 0;
          gap_max          = 0;
          pick_sessions(4);
        end
        "frame_commit_mark": begin
          frames_total     = 1500;
          len_mode         = LEN_SHORT;
          kill_pct         = 30;
          corrupt_pct      = 30;
          gap_max          = 1;
          same_session_pct = 60;
          set_weights(1, 1, 1, 3, 3, 2, 2, 2, 0);
          pick_sessions(3);
        end
        default: begin
          fail($sformatf("unknown test %s", test_name));
        end
      endcase
    end
  endfunction

  function automatic bit scenario_met(output string why);
    why = "";
    case (test_name)
      "frame_split_prefix":
        if (n_split3 < 10 || n_end_pos1 < 10 || n_end_pos2 < 10)
          why = $sformatf("header split in three %0d, ends after byte 1 %0d, after byte 2 %0d",
                          n_split3, n_end_pos1, n_end_pos2);
      "frame_three_ends":
        if (n_three_end_beats < 50 || n_mixed_three < 5)
          why = $sformatf("beats with three ends %0d, with mixed types %0d", n_three_end_beats,
                          n_mixed_three);
      "frame_heartbeat_flood":
        if (n_hb_full < 20) why = $sformatf("full heartbeat segments committed %0d", n_hb_full);
      "frame_fifo_full_kill":
        if (n_refused < 3 || n_room_exact < 1)
          why = $sformatf("segments refused for room %0d, accepted with records equal to the room %0d",
                          n_refused, n_room_exact);
      "frame_kill_framing_error":
        if (n_error_kills < 20 || n_error_commits < 3 || n_clears < 3)
          why = $sformatf("framing errors killed %0d, committed %0d, clears %0d", n_error_kills,
                          n_error_commits, n_clears);
      "frame_error_split_length":
        if (n_error_at_end < 5 || n_error_commits < 10)
          why = $sformatf("committed segments ending on an out-of-range length %0d, framing errors committed %0d",
                          n_error_at_end, n_error_commits);
      "frame_reset_mid":
        if (n_resets != 1 || n_commits < n_commits_at_reset + 300)
          why = $sformatf("resets %0d, commits after the reset %0d", n_resets,
                          n_commits - n_commits_at_reset);
      "frame_session_records":
        if (n_four_session < 10 || n_fifth_session < 3)
          why = $sformatf("committed segments with four session records %0d, ending on a fifth %0d",
                          n_four_session, n_fifth_session);
      "frame_replay":
        if (n_accept_dup_beats < 5 || n_dups < 200 || n_dup_span_commit < 10 ||
            n_dup_span_kill < 5 || n_hidden_beats < 5 || n_dup_three_beats < 1)
          why = $sformatf("LOGIN_ACCEPT and duplicate start in one beat %0d, duplicates dropped %0d, count carried over a commit %0d, over a kill %0d, beats of duplicates only %0d, three ends with a duplicate %0d",
                          n_accept_dup_beats, n_dups, n_dup_span_commit, n_dup_span_kill,
                          n_hidden_beats, n_dup_three_beats);
      "frame_replay_bytes":
        if (n_dups < 30 || n_dup_span_commit < 100 || n_dup_span_kill < 20 ||
            n_hidden_sessions < 1)
          why = $sformatf("duplicates dropped %0d, count carried over a commit %0d, over a kill %0d, session messages hidden at a segment end %0d",
                          n_dups, n_dup_span_commit, n_dup_span_kill, n_hidden_sessions);
      "frame_replay_ahead":
        if (n_replay_errors < 5 || n_replays < 20)
          why = $sformatf("committed LOGIN_ACCEPT errors for R above N %0d, replays %0d",
                          n_replay_errors, n_replays);
      "frame_cut":
        if (n_cut_set < 20 || n_cut_clear_idle < 5 || n_cut_after_kill < 3 ||
            n_cut_then_commit < 10)
          why = $sformatf("clears owing a cut %0d, clears with no message open %0d, cut again after a kill %0d, cut segments committed %0d",
                          n_cut_set, n_cut_clear_idle, n_cut_after_kill, n_cut_then_commit);
      "frame_stamp_late":
        if (n_ts_late < 20 || n_kills < 20 || n_commits < 500)
          why = $sformatf("first beats after the next frame's stamp %0d, kills %0d, commits %0d",
                          n_ts_late, n_kills, n_commits);
      "frame_commit_mark":
        if (n_tail_gap[0] == 0 || n_tail_gap[1] == 0 || n_tail_gap[2] + n_tail_gap[3] == 0)
          why = $sformatf("terminate to last payload gaps 0:%0d 1:%0d 2:%0d 3+:%0d", n_tail_gap[0],
                          n_tail_gap[1], n_tail_gap[2], n_tail_gap[3]);
      default:
        if (n_kills < 20 || n_commits < 500)
          why = $sformatf("kills %0d commits %0d", n_kills, n_commits);
    endcase
    return why == "";
  endfunction

  // ---- Reset in traffic -----------------------------------------------------

  function automatic void check_quiet(string when);
    if (dec_tvalid || frame_session_commit.valid || frame_session_rec_valid ||
        frame_ordtab_rec_valid)
      fail($sformatf("output active %s: dec_tvalid %0b commit %0b records %0b %0b", when,
                     dec_tvalid, frame_session_commit.valid, frame_session_rec_valid,
                     frame_ordtab_rec_valid));
  endfunction

  // Everything in flight is lost, and the state clear after reset leaves
  // every session at the start of a new connection.
  task automatic reset_in_traffic();
    longint unsigned limit;
    @(negedge clk);
    running = 1'b0;
    tcprx_frame_beat.valid    = 1'b0;
    rxparse_verdict.valid     = 1'b0;
    tcprx_frame_clear_valid   = 1'b0;
    rxparse_frame_hdr_valid   = 1'b0;
    rst_n                     = 1'b0;
    $display("reset in cycle %0d with %0d frames planned and %0d segments open", now,
             plans.size(), unresolved.size());
    repeat (4) begin
      @(negedge clk);
      check_quiet("in reset");
    end
    rst_n = 1'b1;
    limit = 0;
    do begin
      @(negedge clk);
      check_quiet("before frame_init_done");
      limit++;
    end while (!frame_init_done && limit < 20000);
    if (!frame_init_done) fail("frame_init_done not seen after the reset in traffic");

    plans.delete();
    expected_out.delete();
    expected_beat.delete();
    mark_queue.delete();
    unresolved.delete();
    exp_session_q.delete();
    exp_ordtab_q.delete();
    obs_session_q.delete();
    obs_ordtab_q.delete();
    obs_session_cycle.delete();
    obs_ordtab_cycle.delete();
    committed_records         = 0;
    popped_records            = 0;
    committed_session_records = 0;
    popped_session_records    = 0;
    prev_session_valid        = 1'b0;
    prev_ordtab_valid         = 1'b0;
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      plans_open[s]   = 0;
      seg_open[s]     = 1'b0;
      clear_wanted[s] = 1'b0;
    end
    foreach (use_sessions[i]) open_connection(use_sessions[i], 1'b1);

    // First payload beat in the first cycle the clock process drives
    next_pos = (now - 10) * 8;
    n_resets++;
    n_commits_at_reset = n_commits;
    running = 1'b1;
  endtask

  // ---- Main -----------------------------------------------------------------

  initial begin
    string why;
    longint unsigned limit;

    tcprx_frame_beat          = '0;
    rxparse_verdict           = '0;
    tcprx_frame_clear_valid   = 1'b0;
    tcprx_frame_clear_session = '0;
    rxparse_frame_hdr_valid   = 1'b0;
    time_frame_rx_ts          = '0;
    session_frame_rec_ready   = 1'b0;
    ordtab_frame_rec_ready    = 1'b0;
    // Reset falls after time 0, so the asynchronous reset sees an edge
    // before the first clock edge
    rst_n                     = 1'b1;
    running                   = 1'b0;
    draining                  = 1'b0;
    errors                    = 0;
    now                       = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "frame_random_1";
    debug = $test$plusargs("debug");
    if (!$value$plusargs("max_prints=%d", max_prints)) max_prints = MAX_PRINTS;
    // Random tests are named frame_random_<seed> or frame_small_random_<seed>
    seed      = 1;
    is_random = 1'b0;
    for (int i = test_name.len() - 1; i > 0; i--) begin
      if (test_name[i] == "_") begin
        if (test_name.substr(0, i) inside {"frame_random_", "frame_small_random_"}) begin
          is_random = 1'b1;
          seed      = test_name.substr(i + 1, test_name.len() - 1).atoi();
        end
        break;
      end
    end
    if (!is_random && !$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    configure();
    foreach (use_sessions[i]) open_connection(use_sessions[i]);
    next_pos = 64 * 8;
    $display("test %s seed %0d sessions %p frames %0d", test_name, seed, use_sessions,
             frames_total);

    // Reset, then wait for the state RAM clear
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    limit = 0;
    while (!frame_init_done && limit < 20000) begin
      @(posedge clk);
      limit++;
    end
    if (!frame_init_done) fail("frame_init_done not seen within 20000 cycles");
    @(posedge clk);
    running = 1'b1;

    // Traffic
    watchdog = 4000 + longint'(frames_total) * 400;
    if (test_name == "frame_reset_mid") begin
      while (frames_started < frames_total / 2) @(posedge clk);
      repeat (rng.range(1, 120)) @(posedge clk);
      reset_in_traffic();
    end
    while ((frames_started < frames_total || plans.size() != 0 || unresolved.size() != 0) &&
           now < watchdog)
      @(posedge clk);
    if (now >= watchdog) fail($sformatf("watchdog: traffic not done in %0d cycles", watchdog));

    // Drain the records with ready held high
    draining = 1'b1;
    limit    = now + 4000;
    while ((exp_session_q.size() != 0 || exp_ordtab_q.size() != 0 || obs_session_q.size() != 0 ||
            obs_ordtab_q.size() != 0) && now < limit)
      @(posedge clk);
    repeat (50) @(posedge clk);
    if (exp_session_q.size() != 0 || exp_ordtab_q.size() != 0)
      fail($sformatf("%0d session and %0d order-table records never released",
                     exp_session_q.size(), exp_ordtab_q.size()));
    if (obs_session_q.size() != 0 || obs_ordtab_q.size() != 0)
      fail($sformatf("%0d session and %0d order-table records released and never committed",
                     obs_session_q.size(), obs_ordtab_q.size()));
    if (frame_tcprx_room.app != GY_FRAME_APP_RECS || frame_tcprx_room.ses != GY_FRAME_SES_RECS)
      fail($sformatf("room app %0d session %0d when idle and drained", frame_tcprx_room.app,
                     frame_tcprx_room.ses));
    if (!scenario_met(why)) fail($sformatf("scenario not reached: %s", why));

    $display("segments %0d commits %0d kills %0d (framing error %0d, record FIFO %0d)",
             n_segments, n_commits, n_kills, n_error_kills, n_fifo_kills);
    $display("records %0d, most held %0d, framing errors committed %0d, clears %0d", n_records,
             n_max_pending, n_error_commits, n_clears);
    $display("segments refused for room %0d, accepted with records equal to the room %0d",
             n_refused, n_room_exact);
    $display("three-end beats %0d (mixed %0d), header split in three %0d, ends after length byte 1 %0d / 2 %0d",
             n_three_end_beats, n_mixed_three, n_split3, n_end_pos1, n_end_pos2);
    $display("bulletins spanning segments %0d, full heartbeat segments %0d, overlaps %0d, duplicates %0d, empty frames %0d",
             n_bulletin_spans, n_hb_full, n_overlap, n_dup, n_empty);
    $display("marks on data %0d, on null transfer %0d, terminate gaps 0:%0d 1:%0d 2:%0d 3+:%0d",
             n_mark_data, n_mark_null, n_tail_gap[0], n_tail_gap[1], n_tail_gap[2],
             n_tail_gap[3]);
    $display("segments without a message end: activity 0 in %0d, activity 1 in %0d",
             n_activity_no_end[0], n_activity_no_end[1]);
    $display("most records ending in one beat of a committed segment %0d, most session records held at a commit %0d",
             n_most_records_beat, n_most_session_held);
    $display("committed segments with four session records %0d, ending on a fifth session message %0d, on an out-of-range length %0d",
             n_four_session, n_fifth_session, n_error_at_end);
    $display("timestamps checked %0d, of first beats after the next frame's stamp %0d",
             n_ts_checked, n_ts_late);
    $display("replays %0d, duplicates dropped %0d, LOGIN_ACCEPT and duplicate start in one beat %0d, beats of duplicates only %0d, three ends with a duplicate %0d",
             n_replays, n_dups, n_accept_dup_beats, n_hidden_beats, n_dup_three_beats);
    $display("duplicate count carried over a commit %0d, over a kill %0d, session messages hidden at a segment end %0d, R above N committed %0d",
             n_dup_span_commit, n_dup_span_kill, n_hidden_sessions, n_replay_errors);
    $display("clears owing a cut %0d, with no message open %0d, cut again after a kill %0d, cut segments committed %0d",
             n_cut_set, n_cut_clear_idle, n_cut_after_kill, n_cut_then_commit);
    $display("cycles %0d", now);
    if (errors == 0) $display("PASS: %s", test_name);
    else $display("FAIL: %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
