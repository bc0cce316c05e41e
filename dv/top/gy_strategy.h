// =============================================================================
// gy_strategy.h : Strategy-side message reassembler
// =============================================================================

#ifndef GY_STRATEGY_H
#define GY_STRATEGY_H

#include <stdint.h>

typedef void (*gys_error_fn)(const char *text);

void gys_init(gys_error_fn error);
void gys_reset(void);
void gys_transfer(int port, int session, uint64_t data, int keep, int last, int seg_first,
                  int cut, int msg_start, int msg_end, int commit, int kill);
void gys_finish(int sessions);
uint32_t gys_messages(int session);
uint32_t gys_sequenced(int session);
uint32_t gys_partials_dropped(int session);
uint32_t gys_cut_marks(int session);

#endif
