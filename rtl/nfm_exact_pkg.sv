// =============================================================================
// nfm_exact_pkg.sv : lookup pipeline types of nfm_exact
// =============================================================================

package nfm_exact_pkg;

  import nfm_pkg::*;

  // ===========================================================================
  // Lookup stream items
  // ===========================================================================

  // Table operation kinds keep their table_op_kind_e codes
  typedef enum logic [2:0] {
    ITEM_READ        = 3'd0,
    ITEM_WRITE_SLOT  = 3'd1,
    ITEM_WRITE_STASH = 3'd2,
    ITEM_WRITE_WILD  = 3'd3,
    ITEM_FENCE       = 3'd4,
    ITEM_PACKET      = 3'd5,
    ITEM_MARKER      = 3'd6,
    ITEM_RULE_MARK   = 3'd7
  } item_kind_e;

  typedef struct packed {
    logic                   rx_port;
    logic [TIME_W-1:0]      timestamp;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [CELL_W-1:0]      handle;
    phdr_t                  header;
  } packet_info_t;

  // Key is the packet key, the entry key of a table op, or the rule value
  typedef struct packed {
    item_kind_e             kind;
    logic [CMD_SLOT_W-1:0]  cmd_slot;
    logic [EXACT_WAY_W-1:0] walk;
    packet_info_t           packet;
    flow_key_t              key;
  } lookup_item_t;

  typedef struct packed {
    item_kind_e             kind;
    logic [CMD_SLOT_W-1:0]  cmd_slot;
    logic [EXACT_WAY_W-1:0] walk;
    packet_info_t           packet;
  } tail_item_t;

  // Table write fields, needed up to the read point only. A table operation
  // has no packet fields, so they ride in the low bits of lookup_item_t.packet,
  // and so does the sequence of a rule mark.
  typedef struct packed {
    logic [EXACT_WAY_W-1:0]   way;
    logic [EXACT_INDEX_W-1:0] index;
    logic [STASH_W-1:0]       stash_index;
    logic [WILD_W-1:0]        wild_index;
    logic                     valid;
    flow_key_t                mask;
    action_t                  action;
  } table_write_t;

  localparam int unsigned TABLE_WRITE_W = $bits(table_write_t);
  localparam int unsigned PACKET_INFO_W = $bits(packet_info_t);

  typedef struct packed {
    logic                     hit;
    logic [STASH_W-1:0]       hit_index;
    action_t                  action;
    logic [STASH_ENTRIES-1:0] free;
  } stash_result_t;

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  typedef struct packed {
    item_kind_e    kind;
    packet_info_t  packet;
    action_t       action;
    match_source_e match_source;
    table_result_t result;
  } resolved_item_t;

endpackage
