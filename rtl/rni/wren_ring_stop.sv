// Ring stop of one class

module wren_ring_stop
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type flit_t = wren_ring_req_t,
    parameter int unsigned ParityWidth = RingReqParWidth,
    parameter bit Broadcast = 1'b1,
    localparam int unsigned Depth = Cfg.ring_depth,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic rst_ni,
    input logic link_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic link_ready_i,

    // Link from upstream, with the checks of the arriving flit
    input  logic                    in_valid_i,
    input  flit_t                   in_flit_i,
    input  logic  [ParityWidth-1:0] in_parity_i,
    input  logic  [ParityWidth-1:0] in_mismatch_i,
    input  logic                    in_eject_i,
    input  logic                    in_forward_i,
    output logic                    in_credit_o,
    input  logic                    up_ready_i,

    // Link to downstream
    output logic                    out_valid_o,
    output flit_t                   out_flit_o,
    output logic  [ParityWidth-1:0] out_parity_o,
    input  logic                    out_credit_i,
    input  logic                    down_ready_i,

    // Ejection from the buffer head
    output logic  eject_valid_o,
    input  logic  eject_ready_i,
    output logic  eject_o,
    output flit_t head_o,

    // Local injection
    input  logic                    inject_valid_i,
    output logic                    inject_ready_o,
    input  flit_t                   inject_flit_i,
    input  logic  [ParityWidth-1:0] inject_parity_i,

    // Fault injection and parity events
    input  logic      fault_i,
    output logic      fault_done_o,
    output wren_err_t err_o
);

  // Injection leaves one slot downstream for pass-through, so a full ring still moves
  localparam int unsigned InjectCredits = 2;
  localparam int unsigned PassCredits = 1;
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  // A local flit that waits StarveCycles holds pass-through while credits keep arriving
  localparam int unsigned StarveCycles = 16;
  localparam int unsigned HoldWindow = 8;
  localparam int unsigned HoldCredits = 2;
  localparam int unsigned WaitWidth = $clog2(StarveCycles + 1);
  localparam logic [WaitWidth-1:0] StarveCount = WaitWidth'(StarveCycles);

  typedef struct packed {
    flit_t flit;
    logic [ParityWidth-1:0] parity;
    logic bad;
    logic eject;
    logic forward;
  } slot_t;

  typedef enum logic {
    TurnPass   = 1'b0,
    TurnInject = 1'b1
  } turn_e;

  logic                        push;
  slot_t                       push_slot;
  logic                        push_ready;
  logic                        head_valid;
  slot_t                       head;
  logic      [ CountWidth-1:0] occupancy;
  logic                        pop;
  logic      [ CountWidth-1:0] free_slots;
  logic      [ CountWidth-1:0] credits;
  logic                        pass_request;
  logic                        pass_ready;
  logic                        pass_eligible;
  logic                        inject_eligible;
  logic                        grant_pass;
  logic                        grant_inject;
  logic                        send;
  logic                        drop;
  logic                        retire;
  logic                        copy;
  logic                        flip;
  turn_e                       turn_q;
  logic      [  WaitWidth-1:0] wait_q;
  logic      [ HoldWindow-1:0] recent_q;
  logic                        draining;
  logic                        starving;
  logic                        hold;
  logic                        out_valid_q;
  flit_t                       out_flit_q;
  logic      [ParityWidth-1:0] out_parity_q;
  logic                        fault_done_q;
  wren_err_t                   err_q;

  // Accept flits only while the sender is up
  assign push = in_valid_i && up_ready_i;
  assign push_slot = '{
          flit: in_flit_i,
          parity: in_parity_i,
          bad: |in_mismatch_i,
          eject: in_eject_i,
          forward: in_forward_i
      };

  wren_fifo #(
      .data_t(slot_t),
      .Depth (Depth)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_slot),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     (occupancy)
  );

  // Classify the head
  assign drop = head_valid && head.bad;
  assign pass_request = head_valid && !head.bad && head.forward;
  assign retire = head_valid && !head.bad && !head.forward && !head.eject;

  // Check credits, holding pass-through while a starved injection gathers two
  assign pass_ready = pass_request && down_ready_i && (credits >= CountWidth'(PassCredits));
  assign pass_eligible = pass_ready && !hold;
  assign inject_eligible = down_ready_i && (credits >= CountWidth'(InjectCredits));

  // Share the output round-robin
  assign inject_ready_o = inject_eligible && (!pass_eligible || turn_q == TurnInject);
  assign grant_inject = inject_valid_i && inject_ready_o;
  assign grant_pass = pass_eligible && !grant_inject;
  assign send = grant_pass || grant_inject;

  // Eject alone, or copy a broadcast as it moves on
  // A unicast class never ejects and forwards one flit, so its ejection does not wait for the
  // pass grant. The grant depends on the local injection, which for requests comes late from
  // the L1 miss path and would otherwise run on into the slice's admission in the same cycle.
  assign copy = Broadcast && head.forward;
  assign eject_valid_o = head_valid && !head.bad && head.eject;
  assign eject_o = eject_valid_o && (copy ? grant_pass : eject_ready_i);
  assign head_o = head.flit;

  // Free the head
  assign pop = drop || retire || grant_pass || (eject_o && !copy);
  assign free_slots = FullCount - occupancy + CountWidth'(pop) - CountWidth'(push);

  wren_ring_credit #(
      .Cfg(Cfg)
  ) u_credit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_rst_ni (link_rst_ni),
      .credit_i    (out_credit_i),
      .down_ready_i(down_ready_i),
      .take_i      (send),
      .count_o     (credits),
      .link_ready_i(link_ready_i),
      .up_ready_i  (up_ready_i),
      .free_i      (pop),
      .free_slots_i(free_slots),
      .credit_o    (in_credit_o)
  );

  // Count the cycles a local flit waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!inject_valid_i || grant_inject) begin
      wait_q <= '0;
    end else if (wait_q != StarveCount) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Record the downstream credits of the last HoldWindow cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[HoldWindow-2:0], out_credit_i};
    end
  end

  // Hold pass-through for a starved flit only while the downstream drains
  // A hold keeps a free slot of the class in place. A stop holds only after two credits in the
  // window, so a single free slot circling a full ring is never held and every hold ends within
  // HoldWindow cycles of the downstream stopping.
  assign draining = $countones(recent_q) >= HoldCredits;
  assign starving = wait_q == StarveCount;
  assign hold = starving && draining;

  // Pass the turn after each grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= TurnPass;
    end else if (grant_pass) begin
      turn_q <= TurnInject;
    end else if (grant_inject) begin
      turn_q <= TurnPass;
    end
  end

  // Flip one parity bit of the next flit sent
  assign flip = fault_i && !fault_done_q && send;

  // Load the output register, its valid in the link reset domain
  always_ff @(posedge clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_done_q <= 1'b0;
    end else begin
      fault_done_q <= flip;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_flit_q   <= grant_pass ? head.flit : inject_flit_i;
      out_parity_q <= (grant_pass ? head.parity : inject_parity_i) ^ ParityWidth'(flip);
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_flit_o   = out_flit_q;
  assign out_parity_o = out_parity_q;
  assign fault_done_o = fault_done_q;

  // Report a bad flit as it is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= push && push_slot.bad;
      err_q.severity <= SevCorrected;
      err_q.info <= ErrInfoWidth'(in_mismatch_i);
    end
  end

  assign err_o = err_q;

  // Assertions
  initial begin
    assert (Depth >= InjectCredits)
    else $error("wren_ring_stop: ring_depth must cover the injection credits");
    assert (ParityWidth <= ErrInfoWidth)
    else $error("wren_ring_stop: parity groups exceed the error information");
  end

  NoOverflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push || push_ready);

  InjectHasTwoCredits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !grant_inject || credits >= CountWidth'(InjectCredits));

  OneGrant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_pass && grant_inject));

  SendOnlyWhileLinked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !send || link_ready_i);

  // A request that its L1 withdraws leaves the hold on for one more cycle
  HoldOnlyWhileWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hold || inject_valid_i || $past(
      inject_valid_i
  ));

  StarvedFlitLeavesWithTwoCredits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(hold && down_ready_i && credits >= CountWidth'(InjectCredits)) || grant_inject);

  SendOnlyWithCredit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !send || (down_ready_i && credits != '0));

  UnicastEjectsOrForwards :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    Broadcast || !(head_valid && head.eject && head.forward));

  CopyNeverWaits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(eject_valid_o && head.forward) || eject_ready_i);

  BadNeverLeaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_pass || eject_o) || !head.bad);

  FaultDoneAfterFlip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fault_done_q || $past(flip));

  InjectWinsItsTurn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pass_eligible && inject_valid_i && inject_eligible && turn_q == TurnInject) || grant_inject);

  PassWaitsOneTurn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni && pass_eligible && !grant_pass
  ) || grant_pass || !pass_eligible);

endmodule
