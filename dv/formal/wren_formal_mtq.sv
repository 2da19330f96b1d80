// Miss tracker proof

module wren_formal_mtq
  import wren_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] choice_i
);

  logic answer_once;
  logic outstanding_bounded;
  logic answer_within_bound;
  logic merge_same_walk;
  logic answer_epochs;
  logic answer_not_older;
  logic replay_at_epoch;
  logic entry_once;
  logic outputs_held;
  logic tracked_answered;
  logic tracked_merged_answered;
  logic tracked_dispatched_again;
  logic tracked_waited_answered;
  logic tracked_tagged_answered;
  logic tracked_nofill_answered;
  logic tracked_array_answered;
  logic tracked_shared_answered;
  logic outstanding_full;

  wren_formal_mtq_bench u_bench (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .choice_i                  (choice_i),
      .answer_once_o             (answer_once),
      .outstanding_bounded_o     (outstanding_bounded),
      .answer_within_bound_o     (answer_within_bound),
      .merge_same_walk_o         (merge_same_walk),
      .answer_epochs_o           (answer_epochs),
      .answer_not_older_o        (answer_not_older),
      .replay_at_epoch_o         (replay_at_epoch),
      .entry_once_o              (entry_once),
      .outputs_held_o            (outputs_held),
      .tracked_answered_o        (tracked_answered),
      .tracked_merged_answered_o (tracked_merged_answered),
      .tracked_dispatched_again_o(tracked_dispatched_again),
      .tracked_waited_answered_o (tracked_waited_answered),
      .tracked_tagged_answered_o (tracked_tagged_answered),
      .tracked_nofill_answered_o (tracked_nofill_answered),
      .tracked_array_answered_o   (tracked_array_answered),
      .tracked_shared_answered_o  (tracked_shared_answered),
      .outstanding_full_o         (outstanding_full)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
`ifdef ANSWERS
      AnswerOnce : assert (answer_once);
`endif
`ifdef OUTSTANDING
      OutstandingBounded : assert (outstanding_bounded);
`endif
`ifdef EPOCHS
      MergeSameWalk : assert (merge_same_walk);
      AnswerEpochs : assert (answer_epochs);
      AnswerNotOlderThanIssue : assert (answer_not_older);
`endif
`ifdef ENTRIES
      EntryOnce : assert (entry_once);
`endif
`ifdef PORTS
      OutputsHeld : assert (outputs_held);
      ReplayAtEpoch : assert (replay_at_epoch);
`endif
`ifdef PROGRESS
      AnswerWithinBound : assert (answer_within_bound);
`endif
    end
  end

  // Reachability of the interesting cases
  always_comb begin
    if (rst_ni) begin
      TrackedAnswered : cover (tracked_answered);
      TrackedMergedAnswered : cover (tracked_merged_answered);
      TrackedDispatchedAgain : cover (tracked_dispatched_again);
      TrackedWaitedAnswered : cover (tracked_waited_answered);
      TrackedTaggedAnswered : cover (tracked_tagged_answered);
      TrackedNofillAnswered : cover (tracked_nofill_answered);
      TrackedArrayAnswered : cover (tracked_array_answered);
      TrackedSharedAnswered : cover (tracked_shared_answered);
      OutstandingFull : cover (outstanding_full);
    end
  end

endmodule
