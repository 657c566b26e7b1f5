package edg_filter_model_pkg;

  typedef enum int {
    FILTER_RD  = 0,
    FILTER_WR  = 1,
    FILTER_WRM = 2,
    FILTER_RDS = 3,
    FILTER_RDO = 4,
    FILTER_WB  = 5,
    FILTER_EVC = 6
  } filter_opcode_e;

  typedef enum int {
    REASON_NONE    = 0,
    REASON_RELEASE = 1,
    REASON_FATAL   = 2,
    REASON_CAPTURE = 3,
    REASON_REPLAY  = 4
  } walk_reason_e;

  typedef enum int {
    SLOT_FREE     = 0,
    SLOT_RESERVED = 1,
    SLOT_VICTIM   = 2,
    SLOT_LEAVING  = 3
  } slot_state_e;

  typedef enum int {
    PLACE_NONE   = 0,
    PLACE_SET    = 1,
    PLACE_BUFFER = 2
  } place_e;

  import "DPI-C" function chandle edg_filter_model_new(
    input int sets,
    input int ways,
    input int hosts,
    input int extent_shift
  );
  import "DPI-C" function void edg_filter_model_reset(input chandle model);
  import "DPI-C" function void edg_filter_model_set_fatal(input chandle model, input int mask);
  import "DPI-C" function int edg_filter_model_walk_reserve(input chandle model);
  import "DPI-C" function int edg_filter_model_take_faults(input chandle model);
  import "DPI-C" function int edg_filter_model_reserve(input chandle model, input int host);
  import "DPI-C" function void edg_filter_model_release(
    input chandle model,
    input int host,
    input int index
  );
  import "DPI-C" function void edg_filter_model_complete(
    input chandle model,
    input int host,
    input int index
  );
  import "DPI-C" function int edg_filter_model_free_slots(input chandle model, input int host);
  import "DPI-C" function int edg_filter_model_slot_state(
    input chandle model,
    input int host,
    input int index
  );
  import "DPI-C" function int edg_filter_model_line_count(input chandle model);
  import "DPI-C" function int edg_filter_model_victims(input chandle model);
  import "DPI-C" function int edg_filter_model_head(
    input chandle model,
    output longint unsigned line,
    output int poison
  );
  import "DPI-C" function void edg_filter_model_commit(
    input chandle model,
    input int host,
    input int opcode,
    input longint unsigned line,
    input int index
  );
  import "DPI-C" function int edg_filter_model_eviction(
    input chandle model,
    output longint unsigned line
  );
  import "DPI-C" function int edg_filter_model_walk_needs(input chandle model);
  import "DPI-C" function int edg_filter_model_walk_reason(input chandle model);
  import "DPI-C" function int edg_filter_model_walk_set(input chandle model);
  import "DPI-C" function int edg_filter_model_walks(input chandle model);
  import "DPI-C" function int edg_filter_model_walk_start(
    input chandle model,
    input int reason,
    input int host,
    input longint unsigned extent
  );
  import "DPI-C" function int edg_filter_model_walk_step(input chandle model);
  import "DPI-C" function void edg_filter_model_plan(
    input chandle model,
    output int snoop_inv,
    output int snoop_data,
    output int owner_valid,
    output int owner,
    output int write_back,
    output int poison_write,
    output int lands,
    output int hit
  );
  import "DPI-C" function void edg_filter_model_plan_victim(
    input chandle model,
    output int made,
    output longint unsigned line,
    output int holders,
    output int owned,
    output int host,
    output int index
  );
  import "DPI-C" function void edg_filter_model_plan_state(
    input chandle model,
    output int holders,
    output int owned,
    output int place,
    output int released,
    output int walks_ended,
    output int paused
  );
  import "DPI-C" function int edg_filter_model_line_state(
    input chandle model,
    input longint unsigned line,
    output int holders,
    output int owned,
    output int poison
  );
  import "DPI-C" function int edg_filter_model_pointer(input chandle model, input int set);
  import "DPI-C" function int edg_filter_model_way(
    input chandle model,
    input int set,
    input int way,
    output longint unsigned line,
    output int holders,
    output int owned
  );

endpackage
