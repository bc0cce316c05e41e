// =============================================================================
// gy_strategy.c : Strategy-side message reassembler
// =============================================================================

#include "gy_strategy.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gy_model.h"
#include "gy_peer.h"

#define PORTS     2
#define SESSIONS  64
#define MSG_LIMIT 512

// ---- State ------------------------------------------------------------------------

typedef struct {
  int      active;
  int      len;
  uint8_t  bytes[MSG_LIMIT];
} partial_t;

typedef struct {
  int      len;
  uint8_t  bytes[MSG_LIMIT];
} message_t;

typedef struct {
  partial_t  open;        // message being rebuilt
  partial_t  saved;       // the same at the start of the open segment
  message_t *done;        // messages completed in the open segment
  int        done_count;
  int        done_cap;
  uint32_t   next_seq;    // number of the next sequenced venue message
  uint32_t   messages;
  uint32_t   sequenced;
  uint32_t   partials_dropped;
  uint32_t   cut_marks;
  int        logins_at_reset;
} strat_sess_t;

static struct {
  gys_error_fn error;
  strat_sess_t s[SESSIONS];
  int          seg_session[PORTS];
} st;

static void strat_err(const char *fmt, ...) {
  char text[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(text, sizeof(text), fmt, ap);
  va_end(ap);
  if (st.error) st.error(text);
}

// ---- Control ----------------------------------------------------------------------

void gys_init(gys_error_fn error) {
  int i;
  for (i = 0; i < SESSIONS; i++) free(st.s[i].done);
  memset(&st, 0, sizeof(st));
  st.error = error;
  for (i = 0; i < SESSIONS; i++) st.s[i].next_seq = 1;
}

// A hardware reset clears SESSION_IN_VSEQ, so the venue replays every
// message from the first and the strategy takes them all again.
void gys_reset(void) {
  int i;
  for (i = 0; i < SESSIONS; i++) {
    strat_sess_t *s = &st.s[i];
    s->open.active = 0;
    s->saved.active = 0;
    s->done_count = 0;
    s->next_seq = 1;
    s->logins_at_reset = gyp_sess(i)->login_count;
  }
}

// ---- Delivery ---------------------------------------------------------------------

static void deliver(int si, const message_t *msg) {
  strat_sess_t *s = &st.s[si];
  gyp_sess_t *venue = gyp_sess(si);
  uint8_t type = msg->bytes[2];
  uint32_t k = s->next_seq;

  s->messages++;
  if (gym_msg_total_len(type, 1) != msg->len) {
    strat_err("strategy session %d: message of %d bytes with type %02x", si, msg->len, type);
    return;
  }
  if (!gym_msg_sequenced(type)) return;
  s->sequenced++;
  s->next_seq++;
  if (k > venue->log_count) {
    strat_err("strategy session %d: sequenced message %u (type %02x) received, the venue sent %u",
              si, k, type, venue->log_count);
    return;
  }
  if ((int)venue->log_len[k - 1] == msg->len && !memcmp(venue->log[k - 1], msg->bytes, msg->len))
    return;
  if (k > 1 && (int)venue->log_len[k - 2] == msg->len &&
      !memcmp(venue->log[k - 2], msg->bytes, msg->len))
    strat_err("strategy session %d: sequenced message %u received twice", si, k - 1);
  else
    strat_err("strategy session %d: sequenced message %u (type %02x) differs from the venue's "
              "(type %02x)", si, k, type, venue->log[k - 1][2]);
}

// Messages are rebuilt from the kept lanes between msg_start and msg_end. A
// segment's messages count only at its commit, and a kill returns the open
// message to where the segment found it. cut drops the open message.
void gys_transfer(int port, int session, uint64_t data, int keep, int last, int seg_first,
                  int cut, int msg_start, int msg_end, int commit, int kill) {
  strat_sess_t *s;
  int lane, i;

  if (session < 0 || session >= SESSIONS || port < 0 || port >= PORTS) return;
  if (seg_first) {
    st.seg_session[port] = session;
    s = &st.s[session];
    s->done_count = 0;
    s->cut_marks += (uint32_t)(cut != 0);
    if (cut && s->open.active) {
      s->open.active = 0;
      s->partials_dropped++;
    }
    s->saved = s->open;
  }
  s = &st.s[st.seg_session[port]];
  if (st.seg_session[port] != session) return;

  for (lane = 0; lane < 8; lane++) {
    uint8_t byte = (uint8_t)(data >> (8 * lane));
    if (!((keep >> lane) & 1)) continue;
    if ((msg_start >> lane) & 1) {
      if (s->open.active)
        strat_err("strategy session %d: message start with %d bytes of another message open",
                  session, s->open.len);
      s->open.active = 1;
      s->open.len = 0;
    } else if (!s->open.active) {
      strat_err("strategy session %d: byte %02x in lane %d outside a message", session, byte,
                lane);
      continue;
    }
    if (s->open.len < MSG_LIMIT) s->open.bytes[s->open.len] = byte;
    s->open.len++;
    if ((msg_end >> lane) & 1) {
      if (s->done_count == s->done_cap) {
        s->done_cap = s->done_cap ? s->done_cap * 2 : 64;
        s->done = realloc(s->done, sizeof(message_t) * (size_t)s->done_cap);
      }
      s->done[s->done_count].len = s->open.len < MSG_LIMIT ? s->open.len : MSG_LIMIT;
      memcpy(s->done[s->done_count].bytes, s->open.bytes, (size_t)s->done[s->done_count].len);
      s->done_count++;
      s->open.active = 0;
    }
  }

  if (!last) return;
  if (commit && !kill) {
    for (i = 0; i < s->done_count; i++) deliver(session, &s->done[i]);
  } else {
    s->open = s->saved;
  }
  s->done_count = 0;
}

// Every sequenced message the venue sent since the last hardware reset
// reached the strategy, once and in order
void gys_finish(int sessions) {
  int i;
  for (i = 0; i < sessions && i < SESSIONS; i++) {
    gyp_sess_t *venue = gyp_sess(i);
    strat_sess_t *s = &st.s[i];
    if (!venue->configured || gym_frame_err_seen(i)) continue;
    if (venue->login_count == s->logins_at_reset) continue;
    if (s->next_seq - 1 != venue->log_count)
      strat_err("strategy session %d: %u sequenced messages received, the venue sent %u", i,
                s->next_seq - 1, venue->log_count);
    if (s->open.active)
      strat_err("strategy session %d: %d bytes of a message still open at the end", i,
                s->open.len);
  }
}

uint32_t gys_messages(int session) { return st.s[session].messages; }
uint32_t gys_sequenced(int session) { return st.s[session].sequenced; }
uint32_t gys_partials_dropped(int session) { return st.s[session].partials_dropped; }
uint32_t gys_cut_marks(int session) { return st.s[session].cut_marks; }
