module ff_dmrs_ctrl #(
    localparam int unsigned SlotCntW = 8,
    localparam int unsigned PosW = 7,
    localparam int unsigned PhaseW = 3,
    localparam int unsigned WaitW = ff_dmrs_pkg::WaitW,
    localparam int unsigned HypW = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               accept_i,
    input  logic                               kill_i,
    input  logic                               measured_i,
    input  logic                               rd_active_i,
    input  logic                               credit_ok_i,
    input  logic                               ratio_valid_i,
    input  logic                               fail_i,
    input  logic                               cordic_valid_i,
    input  logic                               cordic_tag_i,
    input  logic                               chan_done_i,
    input  logic                               pack_done_i,
    input  logic                               res_valid_i,
    output ff_dmrs_pkg::state_e                state_o,
    output ff_dmrs_pkg::state_e                next_o,
    output logic                [SlotCntW-1:0] slot_o,
    output logic                [    PosW-1:0] pos_o,
    output logic                [  PhaseW-1:0] phase_o,
    output logic                [   WaitW-1:0] wait_o,
    output logic                [    HypW-1:0] hyp_o
);

  import ff_dmrs_pkg::*;

  localparam int unsigned PilotSlots = 208;
  localparam int unsigned ChanLastPos = 29;
  localparam int unsigned EdgeLow = 6;
  localparam int unsigned EdgeHigh = 24;
  localparam int unsigned DenseLast = 22;
  localparam int unsigned EqPositions = 72;
  localparam int unsigned EqPeriod = 8;
  localparam int unsigned OwnLastPos = 16;

  state_e state_q;
  state_e state_d;
  logic [SlotCntW-1:0] slot_q;
  logic [PosW-1:0] pos_q;
  logic [PhaseW-1:0] phase_q;
  logic [WaitW-1:0] wait_q;
  logic [HypW-1:0] hyp_q;

  // last slot of each channel sweep group, and of each own-SSS group
  logic [PhaseW-1:0] chan_group_last;
  logic [PhaseW-1:0] own_group_last;

  assign own_group_last = (pos_q == '0) ? 3'd3 : 3'd5;

  always_comb begin
    if (pos_q < 7'(EdgeLow) || pos_q >= 7'(EdgeHigh)) begin
      chan_group_last = 3'd5;
    end else if (pos_q <= 7'(DenseLast)) begin
      chan_group_last = 3'd7;
    end else begin
      chan_group_last = 3'd3;
    end
  end

  // next state
  always_comb begin
    state_d = state_q;
    if (kill_i) begin
      state_d = StIdle;
    end else begin
      unique case (state_q)
        StIdle: if (accept_i) state_d = StSetup;
        StSetup: if (hyp_q == 4'(NumHyp - 1)) state_d = StScan;
        StScan: if (slot_q == SlotCntW'(PilotSlots - 1)) state_d = StScanDrain;
        StScanDrain: if (wait_q == 5'd3) state_d = StPilot;
        StPilot: if (slot_q == SlotCntW'(PilotSlots - 1)) state_d = StPilotDrain;
        StPilotDrain: begin
          if (wait_q == 5'(DrainCycles - 1) && measured_i) begin
            state_d = StOwn;
          end else if (wait_q == 5'(DrainCycles - 1)) begin
            state_d = StDetect;
          end
        end
        StOwn: if (pos_q == 7'(OwnLastPos) && phase_q == own_group_last) state_d = StOwnDrain;
        StOwnDrain: if (wait_q == 5'(OwnDrainCycles - 1)) state_d = StDetect;
        StDetect: if (hyp_q == 4'(NumHyp + 2)) state_d = StRatio;
        StRatio: begin
          if (ratio_valid_i && fail_i) begin
            state_d = StIdle;
          end else if (ratio_valid_i) begin
            state_d = StVector;
          end
        end
        StVector: if (cordic_valid_i) state_d = StRotate;
        StRotate: if (cordic_valid_i && cordic_tag_i) state_d = StChan;
        StChan: if (pos_q == 7'(ChanLastPos) && phase_q == chan_group_last) state_d = StChanDrain;
        StChanDrain: if (chan_done_i) state_d = StEqual;
        StEqual: begin
          if (pos_q == 7'(EqPositions - 1) && phase_q == 3'(EqPeriod - 1)) begin
            state_d = StEqDrain;
          end
        end
        StEqDrain: begin
          if (pack_done_i && !res_valid_i) begin
            state_d = StIdle;
          end
        end
        default: state_d = StIdle;
      endcase
    end
  end

  // state and sweep counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      slot_q  <= '0;
      pos_q   <= '0;
      phase_q <= '0;
      wait_q  <= '0;
      hyp_q   <= '0;
    end else begin
      state_q <= state_d;
      if (state_d != state_q) begin
        slot_q  <= '0;
        pos_q   <= '0;
        phase_q <= '0;
        wait_q  <= '0;
        hyp_q   <= '0;
      end else begin
        if (rd_active_i && state_q != StEqual) begin
          slot_q <= slot_q + SlotCntW'(1);
        end
        if (state_q == StChan) begin
          phase_q <= (phase_q == chan_group_last) ? '0 : phase_q + 3'd1;
          if (phase_q == chan_group_last) begin
            pos_q <= pos_q + 7'd1;
          end
        end
        if (state_q == StOwn) begin
          phase_q <= (phase_q == own_group_last) ? '0 : phase_q + 3'd1;
          if (phase_q == own_group_last) begin
            pos_q <= pos_q + 7'd1;
          end
        end
        if (state_q == StEqual && (phase_q != 3'd0 || credit_ok_i)) begin
          phase_q <= phase_q + 3'd1;
          if (phase_q == 3'(EqPeriod - 1)) begin
            pos_q <= pos_q + 7'd1;
          end
        end
        if (state_q == StSetup || state_q == StDetect) begin
          hyp_q <= hyp_q + 4'd1;
        end
        if (wait_q != 5'h1f) begin
          wait_q <= wait_q + 5'd1;
        end
      end
    end
  end

  assign state_o = state_q;
  assign next_o  = state_d;
  assign slot_o  = slot_q;
  assign pos_o   = pos_q;
  assign phase_o = phase_q;
  assign wait_o  = wait_q;
  assign hyp_o   = hyp_q;

  // assertions
  a_chan_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StChanDrain || wait_q != 5'h1f)
  else $error("channel estimate not finished within 31 cycles of the last read");

endmodule
