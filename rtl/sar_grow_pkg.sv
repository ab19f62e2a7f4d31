package sar_grow_pkg;
  import sar_pkg::*;

  // store
  localparam int unsigned LaneEntries = StoreDepth / Lanes;
  localparam int unsigned EntryWidth = $clog2(LaneEntries);
  localparam int unsigned EntryCountWidth = EntryWidth + 1;
  localparam int unsigned PayloadWidth = $bits(edge_ref_t);

  // lists of one lane
  localparam int unsigned Buckets = 16;
  localparam int unsigned BucketWidth = 4;
  localparam int unsigned ListFrozen = Buckets;
  localparam int unsigned ListPending = Buckets + 1;
  localparam int unsigned ListDormant = Buckets + 2;
  localparam int unsigned Lists = Buckets + 3;
  localparam int unsigned ListWidth = 5;
  localparam int unsigned SubLists = 2;

  // active-cluster count and its per-lane change
  localparam int unsigned CountWidth = 12;
  localparam int unsigned DeltaWidth = 3;

  // the top tag bit marks the requests that are not a lane job's
  localparam int unsigned TagOwnBit = TagWidth - 1;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [ListWidth-1:0] list_t;
  typedef logic [Lists-1:0] list_mask_t;

  typedef struct packed {
    logic last;
    entry_t next;
    logic [PayloadWidth-1:0] payload;
  } store_word_t;

  typedef enum logic [1:0] {
    MODE_EXPAND = 2'd0,
    MODE_SORT   = 2'd1,
    MODE_GROW   = 2'd2
  } mode_e;

  typedef struct packed {
    edge_ref_t edge_ref;
    weight_t   remaining;
  } insert_t;

  function automatic logic cluster_active(uf_rec_t rec);
    return rec.parity && !rec.boundary;
  endfunction

endpackage
