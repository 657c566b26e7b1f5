interface edg_host_if (
    input logic clk
);
  import edg_pkg::*;

  logic                    req_valid;
  logic [    OPCODE_W-1:0] req_opcode;
  logic [       TAG_W-1:0] req_tag;
  logic [ HOST_LINE_W-1:0] req_line;
  logic [      MASK_W-1:0] req_mask;
  logic [      DATA_W-1:0] req_data;
  logic                    req_poison;
  logic [  SNOOP_ID_W-1:0] req_snoop_id;
  logic                    read_credit;
  logic                    write_credit;
  logic                    rsp_valid;
  logic [RSP_OPCODE_W-1:0] rsp_opcode;
  logic [       TAG_W-1:0] rsp_tag;
  logic [      DATA_W-1:0] rsp_data;
  logic                    rsp_poison;
  logic [     ERROR_W-1:0] rsp_error;
  logic [ HOST_LINE_W-1:0] rsp_line;
  logic [  SNOOP_ID_W-1:0] rsp_snoop_id;
  logic [LOAD_CLASS_W-1:0] rsp_load_class;
  logic                    rsp_credit;
  logic                    link_up;
  logic                    active;
endinterface
