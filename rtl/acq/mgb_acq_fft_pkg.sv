// Formats of the acquisition FFT
package mgb_acq_fft_pkg;

  localparam int unsigned FftPoints = 2048;
  localparam int unsigned FftStages = 11;
  localparam int unsigned FftIndexWidth = 11;
  localparam int unsigned FftDataWidth = 16;
  localparam int unsigned FftPointWidth = 2 * FftDataWidth;
  localparam int unsigned TwiddleFraction = 14;
  localparam int unsigned TwiddleIndexWidth = 9;

  typedef logic signed [FftDataWidth-1:0] fft_data_t;

  typedef struct packed {
    fft_data_t i;
    fft_data_t q;
  } mgb_fft_point_t;

  // Input point, shift mask read with the first point of a frame
  typedef struct packed {
    logic                 first;
    logic [FftStages-1:0] shift;
    mgb_fft_point_t       point;
  } mgb_fft_req_t;

  // Output point, overflow given with the last point of a frame
  typedef struct packed {
    logic           first;
    logic           last;
    logic           overflow;
    mgb_fft_point_t point;
  } mgb_fft_rsp_t;

  // Point between two stages
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic                 overflow;
    logic [FftStages-1:0] shift;
    mgb_fft_point_t       point;
  } mgb_fft_beat_t;

endpackage
