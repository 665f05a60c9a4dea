// Output queue of the window emitter, around the line of row w08.
// A read is issued only while the queue and the pending read leave room for it, so the queue
// never holds two beats while a read is pending, and the branch of the mutant line cannot be
// reached. The template keeps the issue rule and the queue, and turns everything else into free
// inputs (a beat is 4 bits wide here, since every bit takes the same path).
module w08 (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       sending_q,
    input  logic       beats_left,
    input  logic       m_syn_tready,
    input  logic [3:0] arriving_data,
    input  logic       arriving_last,
    output logic       m_syn_tvalid,
    output logic [3:0] m_syn_tdata,
    output logic       m_syn_tlast
);
  typedef struct packed {
    logic [3:0] data;
    logic       last;
  } beat_t;

  beat_t [1:0] queue_q;
  logic [1:0] count_q;
  logic pend_valid_q;

  beat_t arriving;
  logic accept;
  logic issue;

  assign arriving.data = arriving_data;
  assign arriving.last = arriving_last;
  assign accept = m_syn_tvalid & m_syn_tready;
  assign issue = sending_q & beats_left &
      ({1'b0, count_q} + {2'b0, pend_valid_q} < 3'd2 + {2'b0, accept});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      queue_q <= '0;
    end else begin
      case ({
        accept, pend_valid_q
      })
        2'b01: begin
          count_q <= count_q + 1'b1;
          if (count_q == '0) begin
            queue_q[0] <= arriving;
          end else begin
            queue_q[1] <= arriving;
          end
        end
        2'b10: begin
          count_q <= count_q - 1'b1;
          queue_q[0] <= queue_q[1];
        end
        2'b11: begin
          if (count_q == 2'd1) begin
            queue_q[0] <= arriving;
          end else begin
            // mutant line
            queue_q[1] <= arriving;
          end
        end
        default: ;
      endcase
    end
  end

  assign m_syn_tvalid = rst_n & (count_q != '0);
  assign m_syn_tdata  = queue_q[0].data;
  assign m_syn_tlast  = queue_q[0].last;
endmodule
