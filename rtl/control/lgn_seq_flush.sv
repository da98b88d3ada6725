module lgn_seq_flush
  import lgn_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic clear_req,
    input  logic skew_error,
    input  logic sched_drained,
    input  logic close_done,
    output logic flush_run,
    output logic flush_close,
    output logic clear,
    output logic clear_next
);

  localparam int unsigned CLEAR_CYCLES = 2;
  localparam int unsigned CLEAR_COUNT_W = 2;

  typedef enum logic [2:0] {
    F_RUN,
    F_DRAIN,
    F_CLOSE,
    F_CLOSE_WAIT,
    F_CLEAR
  } flush_state_e;

  flush_state_e                     flush_state;
  logic         [CLEAR_COUNT_W-1:0] clear_count;

  // close the open frame, then clear everything
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state <= F_RUN;
      clear_count <= '0;
    end else begin
      case (flush_state)
        F_RUN: begin
          if (clear_req || skew_error) begin
            flush_state <= F_DRAIN;
          end
        end

        F_DRAIN: begin
          if (sched_drained) begin
            flush_state <= F_CLOSE;
          end
        end

        F_CLOSE: begin
          flush_state <= F_CLOSE_WAIT;
        end

        F_CLOSE_WAIT: begin
          if (close_done) begin
            flush_state <= F_CLEAR;
            clear_count <= CLEAR_COUNT_W'(CLEAR_CYCLES - 1);
          end
        end

        F_CLEAR: begin
          if (clear_count == '0) begin
            flush_state <= F_RUN;
          end else begin
            clear_count <= clear_count - 1'b1;
          end
        end

        default: flush_state <= F_RUN;
      endcase
    end
  end

  assign flush_run = (flush_state == F_RUN);
  assign flush_close = (flush_state == F_CLOSE);
  assign clear = (flush_state == F_CLEAR);

  // clear of the next clock, for the registered readies
  assign clear_next = (flush_state == F_CLOSE_WAIT && close_done) ||
      (flush_state == F_CLEAR && clear_count != '0);

`ifndef SYNTHESIS
  a_clear_next :
  assert property (@(posedge clk) disable iff (!rst_n) clear_next |=> clear);
  a_clear_announced :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> $past(clear_next));
  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) flush_close |=> !flush_close);
`endif

endmodule
