// Error records and fault injection

module wren_ras
  import wren_pkg::*;
  import wren_regs_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // sizes here come from the package
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type err_t = wren_err_t,
    parameter type rec_t = wren_err_rec_t,
    parameter type inject_t = wren_inject_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Error events and interrupt
    input  err_t err_i[NumErrSources],
    output logic irq_o,

    // Fault injection
    output inject_t inject_o,
    input  inject_t inject_done_i,

    // Register interface
    output rec_t                        rec_o             [NumErrSources],
    input  logic    [NumErrSources-1:0] clear_i,
    input  logic                        irq_enable_write_i,
    input  logic    [NumSeverities-1:0] irq_enable_i,
    output logic    [NumSeverities-1:0] irq_enable_o,
    input  inject_t                     inject_arm_i
);

  localparam int unsigned InjectWidth = $bits(inject_t);
  localparam logic [ErrCountWidth-1:0] CountMax = '1;

  rec_t rec_q[NumErrSources];
  rec_t rec_next[NumErrSources];
  logic [NumSeverities-1:0] irq_enable_q;
  logic [NumErrSources-1:0] pending;
  logic irq_q;
  logic [InjectWidth-1:0] armed_q;

  // Update records
  always_comb begin
    for (int s = 0; s < NumErrSources; s++) begin
      rec_next[s] = clear_i[s] ? '0 : rec_q[s];
      if (err_i[s].valid) begin
        if (!rec_next[s].valid) begin
          rec_next[s].valid = 1'b1;
          rec_next[s].severity = err_i[s].severity;
          rec_next[s].overflow = 1'b0;
          rec_next[s].count = ErrCountWidth'(1);
          rec_next[s].info = err_i[s].info;
        end else begin
          rec_next[s].overflow = 1'b1;
          if (rec_next[s].count != CountMax) begin
            rec_next[s].count = rec_next[s].count + 1'b1;
          end
          if (err_i[s].severity > rec_next[s].severity) begin
            rec_next[s].severity = err_i[s].severity;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumErrSources; s++) begin
        rec_q[s] <= '0;
      end
    end else begin
      rec_q <= rec_next;
    end
  end

  assign rec_o = rec_q;

  // Raise the interrupt from enabled records
  always_comb begin
    for (int s = 0; s < NumErrSources; s++) begin
      pending[s] = rec_q[s].valid && irq_enable_q[rec_q[s].severity];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (irq_enable_write_i) begin
        irq_enable_q <= irq_enable_i;
      end
      irq_q <= |pending;
    end
  end

  assign irq_enable_o = irq_enable_q;
  assign irq_o = irq_q;

  // Arm and retire injections
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
    end else begin
      armed_q <= InjectWidth'(inject_arm_i) | (armed_q & ~InjectWidth'(inject_done_i));
    end
  end

  assign inject_o = inject_t'(armed_q);

  // Assertions
  logic [NumErrSources-1:0] event_valid;
  logic [NumErrSources-1:0] record_valid;
  logic [NumErrSources-1:0][$bits(wren_severity_e)-1:0] record_severity;

  always_comb begin
    for (int s = 0; s < NumErrSources; s++) begin
      event_valid[s] = err_i[s].valid;
      record_valid[s] = rec_q[s].valid;
      record_severity[s] = rec_q[s].severity;
    end
  end

  EventMakesRecordValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni
  ) || ((record_valid & $past(
      event_valid
  )) == $past(
      event_valid
  )));

  for (genvar s = 0; s < NumErrSources; s++) begin : gen_rec_checks
    EmptyRecordHoldsNothing :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rec_q[s].valid || (rec_q[s] == '0));

    CountMatchesOverflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rec_q[s].valid || (rec_q[s].overflow == (rec_q[s].count > ErrCountWidth'(1))));

    SeverityNeverFalls :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
        record_valid[s] && !clear_i[s] && rst_ni
    ) || (record_severity[s] >= $past(
        record_severity[s]
    )));
  end

  DoneOnlyWhenArmed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (InjectWidth'(inject_done_i) & ~armed_q) == '0);

  InterruptNeedsRecord :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !irq_o || $past(|pending));

endmodule
