// L2 slice entry flags and PLRU

module wren_l2s_state
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned Sets = Cfg.l2_sets,
    localparam int unsigned SetBits = $clog2(Cfg.l2_sets)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read in the read cycle
    input  logic [SetBits-1:0] read_set_i,
    output logic [   Ways-1:0] read_valid_o,
    output logic [   Ways-1:0] read_large_o,
    output logic [   Ways-1:0] read_guest_o,
    output logic [   Ways-1:0] read_global_o,

    // Fill in the arbitration cycle
    input  logic [   SetBits-1:0] fill_set_i,
    output logic [L2WayWidth-1:0] fill_victim_o,
    input  logic                  fill_write_i,
    input  logic [L2WayWidth-1:0] fill_way_i,
    input  logic                  fill_large_i,
    input  logic                  fill_guest_i,
    input  logic                  fill_global_i,

    // Hit update in the select cycle
    input logic                  touch_i,
    input logic [   SetBits-1:0] touch_set_i,
    input logic [L2WayWidth-1:0] touch_way_i,

    // Clears in the select cycle
    input logic [SetBits-1:0] clear_set_i,
    input logic [   Ways-1:0] clear_ways_i,
    input logic               clear_large_i,
    input logic               clear_large_guest_i,
    input logic               flash_i
);

  localparam int unsigned PlruBits = 3;

  logic [Sets-1:0][Ways-1:0] valid_q;
  logic [Sets-1:0][Ways-1:0] large_q;
  logic [Sets-1:0][Ways-1:0] guest_q;
  logic [Sets-1:0][Ways-1:0] global_q;
  logic [Sets-1:0][PlruBits-1:0] plru_q;
  logic [Ways-1:0] fill_set_valid;
  logic [PlruBits-1:0] fill_set_plru;
  logic [L2WayWidth-1:0] plru_victim;
  logic [L2WayWidth-1:0] free_way;
  logic free_found;

  // Tree PLRU touch of one way
  function automatic logic [PlruBits-1:0] plru_touch(logic [PlruBits-1:0] state,
                                                     logic [L2WayWidth-1:0] way);
    logic [PlruBits-1:0] next;
    next = state;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  // Read the flags of the read set
  assign read_valid_o = valid_q[read_set_i];
  assign read_large_o = large_q[read_set_i];
  assign read_guest_o = guest_q[read_set_i];
  assign read_global_o = global_q[read_set_i];

  // Choose a victim, invalid ways first
  assign fill_set_valid = valid_q[fill_set_i];
  assign fill_set_plru = plru_q[fill_set_i];
  assign plru_victim = fill_set_plru[0] ? {1'b1, fill_set_plru[2]} : {1'b0, fill_set_plru[1]};

  always_comb begin
    free_found = 1'b0;
    free_way   = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (!fill_set_valid[way]) begin
        free_found = 1'b1;
        free_way   = L2WayWidth'(way);
      end
    end
  end

  assign fill_victim_o = free_found ? free_way : plru_victim;

  // Update the flags, clears of the older operation first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      large_q  <= '0;
      guest_q  <= '0;
      global_q <= '0;
    end else begin
      for (int set = 0; set < Sets; set++) begin
        for (int way = 0; way < Ways; way++) begin
          if (flash_i) begin
            valid_q[set][way] <= 1'b0;
          end else if (clear_large_i && large_q[set][way] &&
                       (guest_q[set][way] == clear_large_guest_i)) begin
            valid_q[set][way] <= 1'b0;
          end else if ((SetBits'(set) == clear_set_i) && clear_ways_i[way]) begin
            valid_q[set][way] <= 1'b0;
          end
          if (fill_write_i && (SetBits'(set) == fill_set_i) && (L2WayWidth'(way) == fill_way_i)) begin
            valid_q[set][way]  <= 1'b1;
            large_q[set][way]  <= fill_large_i;
            guest_q[set][way]  <= fill_guest_i;
            global_q[set][way] <= fill_global_i;
          end
        end
      end
    end
  end

  // Update the PLRU, the fill last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else begin
      if (touch_i) begin
        plru_q[touch_set_i] <= plru_touch(plru_q[touch_set_i], touch_way_i);
      end
      if (fill_write_i) begin
        plru_q[fill_set_i] <= plru_touch(plru_q[fill_set_i], fill_way_i);
      end
    end
  end

  // Assertions
  // verilog_format: off
  initial begin
    assert (Ways == 4)
    else $error("wren_l2s_state: the PLRU tree is built for four ways");
  end

  FillWayInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_write_i || (32'(fill_way_i) < Ways));

  FillNotCleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(fill_write_i) || valid_q[$past(fill_set_i)][$past(fill_way_i)]);
  // verilog_format: on

endmodule
