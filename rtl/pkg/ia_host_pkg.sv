// Host coherence port messages.
package ia_host_pkg;

  import ia_llc_pkg::*;

  typedef logic [AgentBits-1:0] agent_t;

  // HREQ
  typedef enum logic [0:0] {
    HreqRdShared = 1'b0,
    HreqRdOwn    = 1'b1
  } hreq_op_e;

  // HWB
  typedef enum logic [0:0] {
    HwbDirtyEvict = 1'b0,  // two HDAT beats follow
    HwbCleanEvict = 1'b1
  } hwb_op_e;

  // HRSP
  typedef enum logic [2:0] {
    HrspRspI     = 3'd0,
    HrspRspS     = 3'd1,
    HrspRspIFwdM = 3'd2,  // two HDAT beats follow
    HrspRspSFwdM = 3'd3,  // two HDAT beats follow
    HrspGoAck    = 3'd4
  } hrsp_op_e;

  // DBI
  typedef enum logic [0:0] {
    DbiSnpInv  = 1'b0,
    DbiSnpData = 1'b1
  } dbi_op_e;

  // DRSP
  typedef enum logic [1:0] {
    DrspGoS   = 2'd0,  // two DDAT beats follow
    DrspGoE   = 2'd1,  // two DDAT beats follow
    DrspWbCmp = 2'd2
  } drsp_op_e;

  typedef struct packed {
    agent_t   agent;
    hreq_op_e op;
    la_t      line;
  } hreq_msg_t;

  typedef struct packed {
    agent_t  agent;
    hwb_op_e op;
    la_t     line;
  } hwb_msg_t;

  typedef struct packed {
    agent_t   agent;
    hrsp_op_e op;
    la_t      line;
  } hrsp_msg_t;

  // One beat of line data in either direction.
  typedef struct packed {
    agent_t              agent;
    la_t                 line;
    logic                half;
    logic                poison;
    logic [BeatBits-1:0] data;
  } hdat_msg_t;

  typedef struct packed {
    agent_t  agent;
    dbi_op_e op;
    la_t     line;
  } dbi_msg_t;

  typedef struct packed {
    agent_t   agent;
    drsp_op_e op;
    la_t      line;
  } drsp_msg_t;

  typedef hdat_msg_t ddat_msg_t;

  // credits the block may hold per inbound channel
  localparam int unsigned HreqCredits = 8;
  localparam int unsigned HwbCredits = 8;
  localparam int unsigned HrspCredits = 8;
  localparam int unsigned HdatCredits = 16;

endpackage
