module edg_hazard_list
  import edg_pkg::*;
#(
    parameter  int unsigned TRACKERS = 192,
    parameter  int unsigned PUSHES   = 2,
    localparam int unsigned INDEX_W  = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [         PUSHES-1:0]              push_i,
    input  logic [         PUSHES-1:0][INDEX_W-1:0] push_entry_i,
    input  logic                                    pop_i,
    input  logic [        INDEX_W-1:0]              next_entry_i,
    output logic [         PUSHES-1:0]              link_valid_o,
    output logic [         PUSHES-1:0][INDEX_W-1:0] link_index_o,
    output logic [         PUSHES-1:0][INDEX_W-1:0] link_entry_o,
    output logic                                    valid_o,
    output logic [        INDEX_W-1:0]              head_o,
    output logic [        INDEX_W-1:0]              tail_o,
    output logic [TRACKER_COUNT_W-1:0]              count_o
);

  logic                       valid_q;
  logic [        INDEX_W-1:0] head_q;
  logic [        INDEX_W-1:0] tail_q;
  logic [TRACKER_COUNT_W-1:0] count_q;
  logic [TRACKER_COUNT_W-1:0] count_d;
  logic [TRACKER_COUNT_W-1:0] push_count;
  logic                       push_any;
  logic [        INDEX_W-1:0] first_entry;
  logic [        INDEX_W-1:0] last_entry;
  logic                       drained;

  // chain the pushes of this cycle behind the tail, in port order
  always_comb begin
    logic chained;
    chained      = valid_q;
    last_entry   = tail_q;
    first_entry  = tail_q;
    push_any     = 1'b0;
    push_count   = '0;
    link_valid_o = '0;
    link_index_o = '0;
    link_entry_o = '0;
    for (int unsigned k = 0; k < PUSHES; k++) begin
      if (push_i[k]) begin
        link_valid_o[k] = chained;
        link_index_o[k] = last_entry;
        link_entry_o[k] = push_entry_i[k];
        if (!push_any) first_entry = push_entry_i[k];
        last_entry = push_entry_i[k];
        chained    = 1'b1;
        push_any   = 1'b1;
        push_count = push_count + 1'b1;
      end
    end
  end

  // the popped head was the only entry, so a push becomes the new head
  assign drained = !valid_q || (pop_i && (count_q == TRACKER_COUNT_W'(1'b1)));
  assign count_d = count_q + push_count - TRACKER_COUNT_W'(pop_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (push_any || pop_i) begin
        valid_q <= (count_d != '0);
        count_q <= count_d;
      end
      if (push_any && drained) begin
        head_q <= first_entry;
      end else if (pop_i) begin
        head_q <= next_entry_i;
      end
      if (push_any) tail_q <= last_entry;
    end
  end

  assign valid_o = valid_q;
  assign head_o  = head_q;
  assign tail_o  = tail_q;
  assign count_o = count_q;

endmodule
