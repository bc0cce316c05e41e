// =============================================================================
// tb_frame_ref.sv : Venue stream generator and reference deframer
// =============================================================================

package tb_frame_ref;
  import gy_pkg::*;

  // ---- Random numbers -------------------------------------------------------

  // Seeded xorshift generator, so a seed gives the same run on every simulator
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'd1;
      repeat (8) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'd2685821657736338717;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'((next() >> 16) % longint'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function byte unsigned octet();
      return byte'(next() >> 40);
    endfunction
  endclass

  // ---- Venue protocol -------------------------------------------------------

  localparam int unsigned SEG_MAX = 1460;

  // Total length of an inbound message type, zero for a type the venue never
  // sends. The engine's own types (login, new order, cancel, replace) are
  // treated as unknown when they arrive from the venue.
  function automatic int unsigned venue_total(byte unsigned kind);
    case (kind)
      8'h41:   return GY_VLEN_LOGIN_ACCEPT;
      8'h4A:   return GY_VLEN_LOGIN_REJECT;
      8'h4F:   return GY_VLEN_LOGOUT;
      8'h48:   return GY_VLEN_HEARTBEAT;
      8'h4B:   return GY_VLEN_ACK;
      8'h46:   return GY_VLEN_FILL;
      8'h55:   return GY_VLEN_REJECT;
      8'h43:   return GY_VLEN_CANCEL_ACK;
      8'h42:   return GY_VLEN_BULLETIN;
      default: return 0;
    endcase
  endfunction

  function automatic bit venue_sequenced(byte unsigned kind);
    return kind inside {8'h4B, 8'h46, 8'h55, 8'h43, 8'h42};
  endfunction

  function automatic bit venue_session_type(byte unsigned kind);
    return kind inside {8'h41, 8'h4A, 8'h4F};
  endfunction

  // Length field of a sequenced type
  function automatic bit venue_sequenced_len(byte unsigned high, byte unsigned low);
    int unsigned length = {high, low};
    foreach (TYPE_LIST[i])
      if (venue_sequenced(TYPE_LIST[i]) && venue_total(TYPE_LIST[i]) == length + 2) return 1'b1;
    return 1'b0;
  endfunction

  // Session messages of one connection, the next one is a framing error
  localparam int unsigned SESSION_ENDS_MAX = 4;

  localparam int unsigned TYPE_COUNT = 9;
  localparam byte unsigned TYPE_LIST[TYPE_COUNT] = '{
    8'h41, 8'h4A, 8'h4F, 8'h48, 8'h4B, 8'h46, 8'h55, 8'h43, 8'h42
  };

  // ---- Expected records -----------------------------------------------------

  typedef struct {
    gy_vrec_t    rec;
    bit          to_session;
    bit          check_clid;
    bit          check_leaves;
    bit          check_fill_qty;
    bit          check_fill_price;
    bit          check_vseq;
    bit          check_reason;
    bit          sequenced;
    int unsigned seq_index;
    int unsigned conn;
    longint      term;
    int unsigned segment;
  } exp_rec_t;

  // Per byte of a segment, in the order sent. A byte from the error lane on
  // is not delivered, and the faulty message keeps no marks.
  // A duplicate's bytes are hidden: sent in their transfer without TKEEP or
  // marks. ends is set on the last byte of every message, hidden or not.
  typedef struct {
    bit          checked;
    bit          deliver;
    bit          hidden;
    bit          start;
    bit          finish;
    bit          ends;
    bit          hidden_start;
    byte unsigned kind;
  } byte_note_t;

  // ---- Venue stream of one connection ---------------------------------------

  class venue_stream;
    byte unsigned bytes[$];
    bit           starts[int unsigned];
    byte unsigned ends[int unsigned];
    int unsigned  weight[TYPE_COUNT];
    int unsigned  bad_permille;
    int unsigned  bad_count;
    int unsigned  session_gap;
    int unsigned  last_session_end;
    logic [3:0]   bad_styles;
    bit           bad_starts[int unsigned];
    // Replay: a LOGIN_ACCEPT names R = N - back with back drawn from
    // replay_back_min..replay_back_max in replay_pct of cases, and R > N in
    // replay_ahead_permille of them. seq_base is the count of sequenced
    // messages committed before the connection.
    int unsigned  replay_pct;
    int unsigned  replay_back_min;
    int unsigned  replay_back_max;
    int unsigned  replay_ahead_permille;
    longint unsigned seq_base;
    longint unsigned seq_taken;
    longint unsigned dup_due;
    int unsigned  accepts;
    int unsigned  replays;

    function new();
      foreach (weight[i]) weight[i] = 1;
      bad_permille = 0;
      bad_count    = 0;
      session_gap  = 0;
      last_session_end = 0;
      bad_styles   = 4'b1111;
      replay_pct   = 0;
      replay_back_min = 1;
      replay_back_max = 3;
      replay_ahead_permille = 0;
      seq_base     = 0;
      seq_taken    = 0;
      dup_due      = 0;
      accepts      = 0;
      replays      = 0;
    endfunction

    // Session messages (login accept, login reject, logout) are kept at
    // least session_gap bytes apart when it is set.
    function byte unsigned pick_type(tb_rng rng);
      int unsigned total = 0;
      int unsigned draw;
      bit          no_session;
      no_session = session_gap != 0 && last_session_end != 0 &&
                   bytes.size() < last_session_end + session_gap;
      foreach (weight[i]) if (!(no_session && i < 3)) total += weight[i];
      if (total == 0) return 8'h48;
      draw = rng.below(total);
      foreach (weight[i]) begin
        if (no_session && i < 3) continue;
        if (draw < weight[i]) return TYPE_LIST[i];
        draw -= weight[i];
      end
      return 8'h48;
    endfunction

    function void put_message(tb_rng rng, byte unsigned kind);
      int unsigned total = venue_total(kind);
      int unsigned base  = bytes.size();
      starts[base] = 1'b1;
      bytes.push_back(byte'((total - 2) >> 8));
      bytes.push_back(byte'(total - 2));
      bytes.push_back(kind);
      for (int unsigned i = 3; i < total; i++) bytes.push_back(rng.octet());
      ends[base+total-1] = kind;
      if (kind inside {8'h41, 8'h4A, 8'h4F}) last_session_end = base + total;
      if (venue_sequenced(kind)) begin
        if (dup_due != 0) dup_due--;
        else seq_taken++;
      end
      if (kind == 8'h41) put_replay(rng, base);
    endfunction

    // Offset 7 of a LOGIN_ACCEPT: the venue's next sequenced message R
    function void put_replay(tb_rng rng, int unsigned base);
      longint unsigned next_seq = seq_base + seq_taken + 1;
      longint unsigned replay   = next_seq;
      accepts++;
      if (replay_ahead_permille != 0 && rng.below(1000) < replay_ahead_permille) begin
        replay = next_seq + rng.range(1, 3);
        bad_starts[base] = 1'b1;
        bad_count++;
      end else if (replay_pct != 0 && rng.chance(replay_pct)) begin
        longint unsigned back = rng.range(replay_back_min, replay_back_max);
        if (back >= next_seq) back = next_seq - 1;
        replay = next_seq - back;
        if (back != 0) replays++;
      end
      for (int unsigned i = 0; i < 4; i++) bytes[base+7+i] = byte'(replay >> (24 - 8 * i));
      dup_due = next_seq - replay;
      if (replay > next_seq) dup_due = 0;
    endfunction

    // Framing error: wrong length for a known type, unknown type, or a
    // length out of range
    function void put_bad_message(tb_rng rng);
      int unsigned base = bytes.size();
      int unsigned style;
      int unsigned length;
      byte unsigned kind;
      do style = rng.below(4); while (!bad_styles[style]);
      case (style)
        0: begin
          kind = TYPE_LIST[rng.below(TYPE_COUNT)];
          do length = rng.range(1, 40); while (length + 2 == venue_total(kind));
        end
        1: begin
          // Engine types count as unknown when they come from the venue
          do kind = rng.octet(); while (venue_total(kind) != 0);
          length = rng.range(1, 40);
        end
        2: begin
          kind   = 8'h48;
          length = 0;
        end
        default: begin
          kind   = 8'h4B;
          length = rng.range(GY_MSG_MAX - 1, 2000);
        end
      endcase
      starts[base]     = 1'b1;
      bad_starts[base] = 1'b1;
      bytes.push_back(byte'(length >> 8));
      bytes.push_back(byte'(length));
      bytes.push_back(kind);
      for (int unsigned i = 0; i < 12; i++) bytes.push_back(rng.octet());
      bad_count++;
    endfunction

    function void extend(tb_rng rng, int unsigned upto);
      while (bytes.size() < upto) begin
        if (bad_permille != 0 && rng.below(1000) < bad_permille) put_bad_message(rng);
        else put_message(rng, pick_type(rng));
      end
    endfunction
  endclass

  // ---- Reference deframer ---------------------------------------------------

  // vseq counts the sequenced messages committed since reset and dup the
  // duplicates still to drop. hide marks the open message as a duplicate,
  // and cut is owed to the next segment after a clear that found a message
  // open.
  class ref_state;
    int unsigned  pos;
    int unsigned  total;
    byte unsigned message[GY_MSG_MAX];
    bit           error;
    int unsigned  seq_index;
    int unsigned  header_segment[3];
    int unsigned  session_ends;
    longint unsigned vseq;
    longint unsigned dup;
    bit           hide;
    bit           cut;

    function new();
      pos          = 0;
      total        = 0;
      error        = 1'b0;
      seq_index    = 0;
      session_ends = 0;
      vseq         = 0;
      dup          = 0;
      hide         = 1'b0;
      cut          = 1'b0;
    endfunction

    function ref_state copy();
      ref_state other = new();
      other.pos       = pos;
      other.total     = total;
      other.message   = message;
      other.error     = error;
      other.seq_index = seq_index;
      other.header_segment = header_segment;
      other.session_ends   = session_ends;
      other.vseq      = vseq;
      other.dup       = dup;
      other.hide      = hide;
      other.cut       = cut;
      return other;
    endfunction

    // State after a deframer clear: idle, with the count kept. A message
    // still open from an earlier clear is still open, so its cut stays owed.
    function ref_state cleared();
      ref_state other = new();
      other.vseq = vseq;
      other.cut  = cut || (pos != 0 && !hide);
      return other;
    endfunction
  endclass

  function automatic longint unsigned field_be(ref_state st, int unsigned offset,
                                               int unsigned width);
    longint unsigned value = 0;
    for (int unsigned i = 0; i < width; i++) value = (value << 8) | st.message[offset+i];
    return value;
  endfunction

  typedef enum int {
    ERR_NONE,
    ERR_LENGTH,
    ERR_TYPE,
    ERR_SESSION,
    ERR_REPLAY
  } err_kind_e;

  // Result of one segment through the deframer
  class ref_result;
    byte_note_t  notes[$];
    exp_rec_t    records[$];
    int unsigned seq_count;
    int unsigned ends;
    bit          error;
    err_kind_e   error_kind;
    int          error_index;
    int          error_first;
    int unsigned session_ends;
    int unsigned header_split3;
    int unsigned end_pos1;
    int unsigned end_pos2;
    int unsigned bulletin_spans;
    int unsigned dups;
    int unsigned replays;
    int unsigned accept_dup_beats;
    int unsigned hidden_sessions;
    longint unsigned dup_at_end;
  endclass

  function automatic void make_record(ref_state st, int unsigned session, int unsigned conn,
                                      int unsigned segment, ref exp_rec_t records[$]);
    exp_rec_t want;
    byte unsigned kind = st.message[2];
    want = '{default: '0};
    want.rec.session = gy_sess_t'(session);
    want.conn        = conn;
    want.segment     = segment;
    case (kind)
      8'h41: begin
        want.to_session = 1'b1;
        want.rec.kind   = GY_VREC_LOGIN_ACCEPT;
        want.rec.vseq   = gy_vseq_t'(field_be(st, 3, 4));
        want.check_vseq = 1'b1;
      end
      8'h4A: begin
        want.to_session   = 1'b1;
        want.rec.kind     = GY_VREC_LOGIN_REJECT;
        want.rec.reason   = st.message[3];
        want.check_reason = 1'b1;
      end
      8'h4F: begin
        want.to_session = 1'b1;
        want.rec.kind   = GY_VREC_LOGOUT;
      end
      8'h4B: begin
        want.rec.kind     = GY_VREC_ACK;
        want.rec.clid     = gy_clid_t'(field_be(st, 3, 8));
        want.rec.leaves   = gy_qty_t'(field_be(st, 11, 4));
        want.check_clid   = 1'b1;
        want.check_leaves = 1'b1;
      end
      8'h46: begin
        want.rec.kind         = GY_VREC_FILL;
        want.rec.clid         = gy_clid_t'(field_be(st, 3, 8));
        want.rec.fill_qty     = gy_qty_t'(field_be(st, 11, 4));
        want.rec.fill_price   = gy_price_t'(field_be(st, 15, 8));
        want.rec.leaves       = gy_qty_t'(field_be(st, 23, 4));
        want.check_clid       = 1'b1;
        want.check_fill_qty   = 1'b1;
        want.check_fill_price = 1'b1;
        want.check_leaves     = 1'b1;
      end
      8'h55: begin
        want.rec.kind     = GY_VREC_REJECT;
        want.rec.clid     = gy_clid_t'(field_be(st, 3, 8));
        want.rec.reason   = st.message[11];
        want.check_clid   = 1'b1;
        want.check_reason = 1'b1;
      end
      8'h43: begin
        want.rec.kind     = GY_VREC_CANCEL_ACK;
        want.rec.clid     = gy_clid_t'(field_be(st, 3, 8));
        want.rec.leaves   = gy_qty_t'(field_be(st, 11, 4));
        want.check_clid   = 1'b1;
        want.check_leaves = 1'b1;
      end
      default: return;
    endcase
    if (venue_sequenced(kind)) begin
      want.sequenced  = 1'b1;
      want.seq_index  = st.seq_index;
      want.rec.vseq   = gy_vseq_t'(st.vseq);
      want.check_vseq = 1'b1;
    end
    records.push_back(want);
  endfunction

  // Runs the accepted bytes of one segment through a session's state. The
  // state is updated in place, so the caller passes a copy and keeps it only
  // if the segment commits. Messages that end before a framing error keep
  // their records and count in seq_count. The error lane and every byte after
  // it are not delivered, and the bytes of the faulty message before it are
  // delivered without marks.
  //
  // A message that starts while duplicates remain is hidden when its length
  // field is that of a sequenced type. When the segment ends after its first
  // length byte the length is not known, and it is hidden. A hidden
  // sequenced message is a duplicate: it makes no record and is not counted.
  // A hidden session message still makes its record.
  function automatic ref_result deframe(ref_state st, input byte unsigned data[$],
                                        input int unsigned session, input int unsigned conn,
                                        input int unsigned segment);
    ref_result result = new();
    int unsigned length;
    result.error        = 1'b0;
    result.error_kind   = ERR_NONE;
    result.error_index  = -1;
    result.error_first  = -1;
    result.session_ends = 0;
    st.cut              = 1'b0;
    foreach (data[i]) begin
      byte_note_t note;
      err_kind_e  found;
      note  = '{default: '0};
      found = ERR_NONE;
      if (!st.error) begin
        if (st.pos == 0) begin
          st.hide = 1'b0;
          if (st.dup != 0) begin
            if (i + 1 < data.size()) st.hide = venue_sequenced_len(data[i], data[i+1]);
            else st.hide = 1'b1;
          end
          note.start        = !st.hide;
          note.hidden_start = st.hide;
        end
        note.checked = 1'b1;
        note.deliver = !st.hide;
        note.hidden  = st.hide;
        if (st.pos < 3) st.header_segment[st.pos] = segment;
        st.message[st.pos] = data[i];
        st.pos++;
        if (st.pos == 2) begin
          length = {st.message[0], st.message[1]};
          if (length < 1 || length > GY_MSG_MAX - 2) found = ERR_LENGTH;
          st.total = length + 2;
        end else if (st.pos == 3) begin
          if (venue_total(st.message[2]) != st.total) found = ERR_TYPE;
          else if (st.header_segment[0] != st.header_segment[1] &&
                   st.header_segment[1] != st.header_segment[2])
            result.header_split3++;
        end
        if (found == ERR_NONE && st.pos >= 3 && st.pos == st.total &&
            venue_session_type(st.message[2]) && st.session_ends == SESSION_ENDS_MAX)
          found = ERR_SESSION;
        if (found == ERR_NONE && st.pos >= 3 && st.pos == st.total && st.message[2] == 8'h41 &&
            field_be(st, 7, 4) > longint'(32'(st.vseq + 1)))
          found = ERR_REPLAY;
        if (found != ERR_NONE) begin
          // Faulty message bytes before the error lane carry no marks
          int first = int'(i) - int'(st.pos) + 1;
          if (first < 0) first = 0;
          for (int j = first; j < int'(i); j++) begin
            result.notes[j].checked = 1'b0;
            result.notes[j].start   = 1'b0;
            result.notes[j].finish  = 1'b0;
          end
          note = '{default: '0};
          st.error           = 1'b1;
          result.error       = 1'b1;
          result.error_kind  = found;
          result.error_index = int'(i);
          result.error_first = first;
        end else if (st.pos >= 3 && st.pos == st.total) begin
          note.finish = !st.hide;
          note.ends   = 1'b1;
          note.kind   = st.hide ? 8'h00 : st.message[2];
          result.ends++;
          if (venue_session_type(st.message[2])) begin
            st.session_ends++;
            result.session_ends++;
            if (st.hide) result.hidden_sessions++;
          end
          if (venue_sequenced(st.message[2]) && st.hide) begin
            st.dup--;
            result.dups++;
          end else begin
            if (venue_sequenced(st.message[2])) begin
              st.seq_index++;
              st.vseq++;
              result.seq_count++;
            end
            if (st.message[2] == 8'h42 && int'(i) + 1 < int'(st.total)) result.bulletin_spans++;
            make_record(st, session, conn, segment, result.records);
          end
          if (st.message[2] == 8'h41) begin
            st.dup = longint'(32'(st.vseq + 1)) - field_be(st, 7, 4);
            if (st.dup != 0) result.replays++;
          end
          st.pos  = 0;
          st.hide = 1'b0;
        end
      end
      result.notes.push_back(note);
    end
    if (!st.error) begin
      if (st.pos == 1) result.end_pos1++;
      if (st.pos == 2) result.end_pos2++;
    end
    result.dup_at_end = st.dup;
    return result;
  endfunction

  // ---- Testbench records ----------------------------------------------------

  typedef enum int {
    KIND_DATA,
    KIND_EMPTY,
    KIND_HOST
  } kind_e;

  typedef enum int {
    LEN_RANDOM,
    LEN_BOUNDARY,
    LEN_BYTES,
    LEN_FULL,
    LEN_SHORT,
    LEN_FIXED
  } len_mode_e;

  // ---- Segment expectation --------------------------------------------------

  class seg_info;
    int unsigned id;
    int unsigned session;
    int unsigned conn;
    bit          good;
    longint      term;
    longint      first_out;
    int unsigned acc_len;
    int unsigned first_off;
    int unsigned tail_gap;
    ref_state    end_state;
    ref_result   result;
    int unsigned pending_at_start;
    int unsigned pending_session;
    gy_ts_t      ts;
    bit          ts_late;
    bit          cut;
    logic [7:0]  hidden[$];

    longint      out_cycle[$];
    logic [7:0]  keep[$];
    logic [63:0] data[$];
    logic [7:0]  mark_start[$];
    logic [7:0]  mark_end[$];
    logic [7:0]  checked[$];
    logic [7:0]  deliver[$];
    int          error_beat;
    logic [23:0] end_types[$];
    int unsigned end_count[$];

    int unsigned delivered;
    int unsigned skipped;
    int unsigned most_records_beat;
    bit          mark_seen;
    bit          mark_commit;
    bit          mark_on_data;
    longint      mark_cycle;
    bit          summary_seen;
    gy_frame_commit_t summary;
    bit          error_flag_seen;
  endclass

  class frame_plan;
    kind_e       kind;
    int unsigned session;
    bit          vlan;
    bit          lane4;
    int unsigned pay_len;
    int unsigned overlap_mode;
    bit          good;
    bit          corrupt;
    bit          fcs_drop;
    bit          hit;
    longint      start;
    longint      first_pay;
    longint      term;
    longint      next_start;
    gy_ts_t      ts;
    bit          built;
    longint      beat_cycle[$];
    logic [7:0]  beat_keep[$];
    logic [63:0] beat_data[$];
    seg_info     seg;
  endclass

endpackage
