// FFT window cover points of the test plan.
module cup_fft_window_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic fwd_abort,
    input logic fwd_new_loss,
    input logic inv_abort
);
  c_fwd_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fwd_abort);
  c_fwd_new_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fwd_new_loss);
  c_inv_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inv_abort);
endmodule

bind cup_fft_window cup_fft_window_cover u_cover (.*);
