// ROB age order harness

module fv_rob_age
  import spk_pkg::*;
(
    input logic clk,

    input rob_id_t             any_head,
    input logic    [ROB_W-1:0] any_count,
    input logic    [ROB_W-1:0] any_flush_offset,
    input logic    [ROB_W-1:0] any_offset,
    input logic    [ROB_W-1:0] any_other_offset
);

  localparam int unsigned ENTRIES = CFG_SERVER.rob_entries;

  rob_id_t flush_rob;
  rob_id_t id;
  rob_id_t other_id;
  logic    head_valid;
  logic    count_valid;
  logic    flush_valid;
  logic    in_flight;
  logic    both_in_flight;
  logic    flushed;
  logic    older;
  logic    full_head_kept;

  // Place the flush point and two micro-ops at their offsets from the head
  assign flush_rob = rob_add(any_head, 32'(any_flush_offset), ENTRIES);
  assign id = rob_add(any_head, 32'(any_offset), ENTRIES);
  assign other_id = rob_add(any_head, 32'(any_other_offset), ENTRIES);

  // Bound the ROB state. An offset at or past the count names no micro-op
  // and is left unchecked, so an empty ROB is allowed too.
  assign head_valid = any_head.idx < ROB_W'(ENTRIES);
  assign count_valid = any_count <= ROB_W'(ENTRIES);
  assign flush_valid = any_flush_offset <= any_count;
  assign in_flight = any_offset < any_count;
  assign both_in_flight = in_flight && any_other_offset < any_count;

  // Apply the flush test and the age order
  assign flushed = rob_at_or_after(id, flush_rob);
  assign older = rob_older(id, other_id);

  // Mark a full ROB flushed past its youngest micro-op, checked at the head
  assign full_head_kept = any_count == ROB_W'(ENTRIES) && any_flush_offset == ROB_W'(ENTRIES) &&
      any_offset == '0;

`ifdef FORMAL
  // Assert in the step of the inputs. SymbiYosys checks a clocked assertion
  // one step later, past the end of this one-step proof.
  always_comb begin
    assume (head_valid);
    assume (count_valid);
    assume (flush_valid);
    if (in_flight) begin
      a_flush_age : assert (flushed == (any_offset >= any_flush_offset));
    end
    if (both_in_flight) begin
      a_order : assert (older == (any_offset < any_other_offset));
    end
    c_full_head_kept : cover (full_head_kept);
  end
`else
  // Check the draws of the testbench
  m_head_valid :
  assume property (@(posedge clk) head_valid);

  m_count_valid :
  assume property (@(posedge clk) count_valid);

  m_flush_valid :
  assume property (@(posedge clk) flush_valid);

  // Properties
  a_flush_age :
  assert property (@(posedge clk) !in_flight || flushed == (any_offset >= any_flush_offset));

  a_order :
  assert property (@(posedge clk) !both_in_flight || older == (any_offset < any_other_offset));

  c_full_head_kept :
  cover property (@(posedge clk) full_head_kept);
`endif

endmodule
