// =============================================================================
// gy_ordtab_pkg.sv : Order table entry layout and sizes
// =============================================================================

package gy_ordtab_pkg;
  import gy_pkg::*;

  // ---- Geometry --------------------------------------------------------------
  // Four ways per set. Set fields are sized for the large table and the small
  // build leaves the upper bits zero.
  localparam int unsigned OT_WAYS = 4;
  localparam int unsigned OT_WAY_W = 2;
  localparam int unsigned OT_SET_W = $clog2(GY_LARGE_ORDERS / OT_WAYS);
  localparam int unsigned OT_CB_DEPTH = 4;
  localparam int unsigned OT_CB_PTR_W = $clog2(OT_CB_DEPTH);
  localparam int unsigned OT_DISP_DEPTH = 4;
  localparam int unsigned OT_DISP_PTR_W = $clog2(OT_DISP_DEPTH);
  localparam int unsigned OT_RETIRE_DEPTH = 8;
  localparam int unsigned OT_RETIRE_PTR_W = $clog2(OT_RETIRE_DEPTH);

  typedef logic [OT_SET_W-1:0] ot_set_t;
  typedef logic [OT_WAY_W-1:0] ot_way_t;

  // ---- Entry -----------------------------------------------------------------
  // The key half is read by arm lookups and records, the data half by records
  // only. An entry is SENT until the venue acknowledges it, then LIVE.
  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    gy_clid_t clid;
  } ot_key_t;

  typedef struct packed {
    logic     live;
    gy_qty_t  leaves;
    gy_vseq_t vseq;
    logic     link_valid;
    ot_set_t  link_set;
    ot_way_t  link_way;
  } ot_data_t;

  // ---- Committed order on its way into the table ------------------------------
  typedef struct packed {
    gy_sess_t session;
    gy_clid_t clid;
    ot_set_t  set;
    ot_way_t  way;
    gy_vseq_t vseq;
    logic     link_valid;
    ot_set_t  link_set;
    ot_way_t  link_way;
  } ot_commit_t;

  // ---- Retire of a replaced original --------------------------------------------
  // The set carries the bank bits, because the original can sit in the other
  // bank from the new ID.
  typedef struct packed {
    ot_set_t  set;
    ot_way_t  way;
    gy_sess_t session;
    gy_vseq_t vseq;
  } ot_retire_t;

  // ---- Hash ------------------------------------------------------------------
  // XOR fold of the client order ID into the set index
  function automatic ot_set_t ot_hash(input gy_clid_t clid, input int unsigned set_w);
    ot_set_t folded;
    ot_set_t mask;
    folded = '0;
    for (int unsigned i = 0; i < GY_CLID_W; i += set_w) begin
      folded = folded ^ ot_set_t'(clid >> i);
    end
    mask = ot_set_t'((1 << set_w) - 1);
    return folded & mask;
  endfunction

  // ---- Bank ------------------------------------------------------------------
  // The low bits of the set pick the bank, so that sequential IDs alternate
  function automatic int unsigned ot_bank(input ot_set_t set, input int unsigned banks);
    return 32'(set) & (banks - 1);
  endfunction

endpackage
