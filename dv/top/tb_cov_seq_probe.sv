// Sequencer events for functional coverage

module tb_cov_seq_probe
  import mgo_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input rx_state_e                                 state_q,
    input fft_cfg_t                                  cfg_seq_fft,
    input logic                                      cfg_seq_soft_req,
    input logic      [NumPktSlots-1:0]               alive_q,
    input logic      [NumPktSlots-1:0]               close_req,
    input cause_e    [NumPktSlots-1:0]               close_cause,
    input logic                                      front_active,
    input pkt_id_t                                   front_pkt_q,
    input logic                                      back_valid_q,
    input pkt_id_t                                   back_pkt_q,
    input logic                                      cand_confirm,
    input logic                                      ft_seq_candidate_fail,
    input logic      [                1:0]           cand_q,
    input logic                                      hdr_valid,
    input logic                                      hdr_accept,
    input logic                                      hdr_done_q,
    input logic                                      back_hdr_accept
);

  import "DPI-C" function void mgo_cov_event(
    input string scope,
    input int    kind,
    input int    a,
    input int    b
  );

  // Event kinds, shared with dv/top/coverage.h
  localparam int EvState = 0;
  localparam int EvClose = 1;
  localparam int EvCandidate = 2;
  localparam int EvHeader = 3;
  localparam int EvSoftReset = 4;

  // Where a closed packet was: the front state, waiting behind the front, or in the back end
  localparam int PlaceWaiting = 8;
  localparam int PlaceBackEnd = 9;

  // Header result kinds
  localparam int HeaderEarly = 0;
  localparam int HeaderLate = 1;
  localparam int HeaderBehind = 2;
  localparam int HeaderDiscarded = 3;

  localparam logic [1:0] CandSearch = 2'd3;

  rx_state_e state_seen;
  logic soft_seen;
  int place;

  always @(posedge clk) begin
    if (rst_n) begin
      // Report state changes
      if (state_q != state_seen) begin
        mgo_cov_event($sformatf("%m"), EvState, int'(state_q), 0);
      end
      state_seen <= state_q;

      // Report every closing request with the cause and where the packet was
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        if (close_req[slot]) begin
          if (front_active && (front_pkt_q == pkt_id_t'(slot))) begin
            place = int'(state_q);
          end else if (back_valid_q && (back_pkt_q == pkt_id_t'(slot))) begin
            place = PlaceWaiting;
          end else begin
            place = PlaceBackEnd;
          end
          mgo_cov_event($sformatf("%m"), EvClose, int'(close_cause[slot]),
                        (place << 16) | (int'(cfg_seq_fft.size) << 12) | int'(cfg_seq_fft.cp_len));
        end
      end

      // Report candidate outcomes
      if (cand_confirm) begin
        mgo_cov_event($sformatf("%m"), EvCandidate, 1, 0);
      end
      if (ft_seq_candidate_fail && (cand_q == CandSearch)) begin
        mgo_cov_event($sformatf("%m"), EvCandidate, 0, 0);
      end

      // Report header results
      if (hdr_accept) begin
        mgo_cov_event($sformatf("%m"), EvHeader, hdr_done_q ? HeaderLate : HeaderEarly, 0);
      end else if (back_hdr_accept) begin
        mgo_cov_event($sformatf("%m"), EvHeader, HeaderBehind, 0);
      end else if (hdr_valid) begin
        mgo_cov_event($sformatf("%m"), EvHeader, HeaderDiscarded, 0);
      end

      // Report a soft reset request with a packet open
      if (cfg_seq_soft_req && !soft_seen) begin
        mgo_cov_event($sformatf("%m"), EvSoftReset, int'(|alive_q), 0);
      end
      soft_seen <= cfg_seq_soft_req;
    end else begin
      state_seen <= StDisabled;
      soft_seen  <= 1'b0;
    end
  end

endmodule
