// =============================================================================
// gy_pcs.h : XGMII models of the 25GBASE-R PCS per port
// =============================================================================

#ifndef GY_PCS_H
#define GY_PCS_H

#include <stdint.h>
#include <stdio.h>

#include "gy_peer.h"

#define GYPCS_PORTS 2

// ---- Receive side (toward the engine) ----------------------------------------------

typedef struct {
  uint64_t data;
  uint8_t  ctrl;
  uint64_t lane_id[8];     // frame id per lane, 0 for none
  int      lane_idx[8];    // Ethernet byte index, -1 for preamble and control
  int      start_lane;     // -1 when no start in this beat
  uint64_t start_id;
  int      term_lane;      // -1 when no terminate in this beat
  uint64_t term_id;
} gypcs_rx_beat_t;

typedef struct {
  int      gap_min;        // idle bytes between terminate and start
  int      gap_max;
  uint32_t lane4_pm;       // chance of a lane-4 start where both fit
  int      enabled;
} gypcs_rx_policy_t;

void gypcs_rx_policy(int port, const gypcs_rx_policy_t *pol);
void gypcs_rx_beat(int port, uint64_t cycle, gypcs_rx_beat_t *out);
const gyp_frame_t *gypcs_rx_frame(int port);
int  gypcs_rx_busy(int port);

// ---- Transmit side (from the engine) -----------------------------------------------

typedef struct {
  uint8_t  data[GY_FRAME_MAX + 8];
  int      len;            // with the FCS
  int      killed;         // ended with an error character
  int      fcs_ok;
  int      start_lane;
  uint64_t start_cycle;
  uint64_t end_cycle;
  int      gap;            // idle bytes before the start, -1 after reset
  int      preamble_ok;
} gypcs_tx_frame_t;

typedef void (*gypcs_tx_cb_t)(int port, const gypcs_tx_frame_t *f);
typedef void (*gypcs_err_cb_t)(const char *text);

void gypcs_init(uint64_t seed, gypcs_tx_cb_t tx_cb, gypcs_err_cb_t err_cb);
void gypcs_reset(void);
void gypcs_tx_beat(int port, uint64_t cycle, uint64_t data, uint8_t ctrl);
void gypcs_tx_gap_stats(int port, int *min_gap, double *mean_gap, int *count);

// ---- Capture ---------------------------------------------------------------------

FILE *gypcs_pcap_open(const char *path);
void  gypcs_pcap_write(FILE *f, uint64_t cycle, const uint8_t *frame, int len);

#endif
