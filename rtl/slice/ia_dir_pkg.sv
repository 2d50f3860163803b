// Types of the host directory engine and of the host hold kept in a tracker entry.
package ia_dir_pkg;

  import ia_llc_pkg::*;
  import ia_host_pkg::*;

  typedef logic [NumAgents-1:0] agent_vec_t;

  // PASS KINDS
  typedef enum logic [2:0] {
    DirHostReq  = 3'd0,
    DirHostWb   = 3'd1,
    DirHostRsp  = 3'd2,
    DirClientRd = 3'd3,
    DirClientWr = 3'd4,  // write or stash
    DirEvict    = 3'd5   // victim way of an allocating miss
  } dir_pass_e;

  // HOST HOLD
  typedef enum logic [1:0] {
    LockNone   = 2'd0,
    LockGrant  = 2'd1,  // GO sent, GOAck awaited
    LockSnoop  = 2'd2,  // back-invalidates outstanding on a resident line
    LockVictim = 2'd3   // evicted line held until every back-invalidate is answered
  } dir_lock_e;

  // The directory of a held victim lives here, because its way is reused.
  typedef struct packed {
    dir_lock_e  lock;
    logic       for_request;   // snoop of a host request, kept until its grant
    agent_t     grant_agent;   // granted agent, or the requester of a snoop
    agent_vec_t bi_out;        // back-invalidate outstanding, per agent
    dbi_op_e    bi_op;
    agent_vec_t sharers;       // victim only
    logic       owner;         // victim only
    logic       victim_dirty;
  } dir_hold_t;

  typedef struct packed {
    dir_pass_e  pass;
    agent_t     agent;
    logic [2:0] op;           // hreq_op_e, hwb_op_e or hrsp_op_e, zero extended
    logic       resident;     // line valid in the tag row (C or D)
    agent_vec_t sharers;      // of the resident line
    logic       owner;
    logic       dirty;
    logic       client_lock;  // line or victim locked by a client transaction
    dir_hold_t  hold;         // host hold of the locking entry, LockNone when none
    agent_vec_t unsent;       // back-invalidates of that hold not yet sent
    logic       can_alloc;    // a host miss finds a way, a tracker entry and a buffer
    logic       data_ready;   // both data beats of the message are in the pool
  } dir_in_t;

  typedef enum logic [2:0] {
    DataNone     = 3'd0,
    DataToLine   = 3'd1,  // merge the message's beats into the resident line
    DataToVictim = 3'd2,  // into the held victim's buffer
    DataToMemory = 3'd3,  // orphan writeback
    DataDrop     = 3'd4   // free the beats unused
  } dir_data_e;

  typedef struct packed {
    logic       done;        // the message or pass completes
    logic       retry;       // the pass waits and is replayed
    logic       alloc;       // host miss: allocate and fill, then replay
    logic       dir_write;   // write sharers and owner of the resident line
    agent_vec_t sharers;
    logic       owner;
    logic       set_dirty;
    logic       hold_write;  // replace the host hold of the entry
    dir_hold_t  hold;
    logic       dbi_valid;
    agent_vec_t dbi_agents;
    dbi_op_e    dbi_op;
    logic       go_valid;
    drsp_op_e   go_op;
    logic       wbcmp;
    dir_data_e  data;
    logic       victim_wb;   // released victim is dirty and goes to memory
    logic       release_hold;
    err_kind_e  err;
  } dir_out_t;

endpackage
