// Fabric interface types

package pb_fabric_pkg;

  import pb_pkg::*;

  localparam int WB_COUNT_W = $clog2(WB_LINES + 1);

  // Fabric interface events, one pulse a cycle each
  typedef struct packed {
    logic req_read;
    logic req_prefetch;
    logic req_cmo;
    logic req_write;
    logic req_evict;
    logic req_aged;
    logic snoop;
    logic snoop_data;
    logic fabric_id_error;
    logic [WB_COUNT_W-1:0] wb_lines;
    logic snoop_unique;
    logic wb_full;
  } pb_fabric_events_t;

endpackage
