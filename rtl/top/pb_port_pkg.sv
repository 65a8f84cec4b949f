// Core port types

package pb_port_pkg;

  import pb_pkg::*;

  // A snoop tag is the bank number above the tracker number
  typedef struct packed {
    pb_bank_t    bank;
    pb_tracker_t tracker;
  } pb_port_snoop_tag_t;

  // Bank operation of a core data request
  function automatic pb_req_op_e pb_data_req_op(pb_data_op_e op);
    case (op)
      DOP_READ_SHARED: return RQ_READ_SHARED;
      DOP_READ_UNIQUE: return RQ_READ_UNIQUE;
      DOP_UPGRADE:     return RQ_UPGRADE;
      DOP_WRITEBACK:   return RQ_WRITEBACK;
      DOP_CBO_CLEAN:   return RQ_CBO_CLEAN;
      DOP_CBO_FLUSH:   return RQ_CBO_FLUSH;
      DOP_CBO_INVAL:   return RQ_CBO_INVAL;
      // The reserved code is a protocol error, and a read changes nothing
      default:         return RQ_READ_SHARED;
    endcase
  endfunction

  // Data request as it waits in the port, without its write data
  typedef struct packed {
    logic [DATA_ID_W-1:0] id;
    pb_data_op_e op;
    pb_line_addr_t addr;
  } pb_port_data_hdr_t;

  // WriteBack beat as it is held in the port
  typedef struct packed {
    pb_beat_data_t   data;
    pb_beat_poison_t poison;
  } pb_port_beat_t;

endpackage
