// Widths and register records of the adaptive notch filters
package lgn_notch_pkg;

  // Sample, tone, AR state and zero
  localparam int unsigned NotchSampleW = 10;
  localparam int unsigned ToneW = 11;
  localparam int unsigned ArW = 20;
  localparam int unsigned ZeroW = 24;
  localparam int unsigned ZeroFracW = 22;
  localparam int unsigned ZeroReportW = 16;

  // Power averages and the frequency report
  localparam int unsigned TonePowerW = 22;
  localparam int unsigned ArPowerW = 40;
  localparam int unsigned NotchFreqW = 20;
  localparam int unsigned NotchShiftW = 4;

  localparam int unsigned NotchFilters = 2;

  // Register offsets inside the input-conditioning block
  localparam logic [10:0] NotchBase = 11'h100;
  localparam logic [10:0] NotchStride = 11'h020;
  localparam logic [4:0] NotchOffCtrl = 5'h00;
  localparam logic [4:0] NotchOffThresh = 5'h04;
  localparam logic [4:0] NotchOffStatus = 5'h08;
  localparam logic [4:0] NotchOffFreq = 5'h0C;
  localparam logic [4:0] NotchOffPower = 5'h10;
  localparam logic [4:0] NotchOffZero = 5'h14;

  // Reset values: K = 8, M = 8, L = 8 and a threshold of 2 raw LSB amplitude
  localparam logic [NotchShiftW-1:0] PoleReset = 4'd8;
  localparam logic [NotchShiftW-1:0] StepReset = 4'd8;
  localparam logic [NotchShiftW-1:0] AvgReset = 4'd8;
  localparam logic [TonePowerW-1:0] ThreshReset = TonePowerW'(1024);

  typedef struct packed {
    logic signed [NotchSampleW-1:0] re;
    logic signed [NotchSampleW-1:0] im;
  } notch_sample_t;

  typedef struct packed {
    logic signed [ToneW-1:0] re;
    logic signed [ToneW-1:0] im;
  } notch_tone_t;

  typedef struct packed {
    logic enable;
    logic [NotchShiftW-1:0] pole;
    logic [NotchShiftW-1:0] step;
    logic [NotchShiftW-1:0] avg;
    logic [TonePowerW-1:0] thresh;
  } notch_cfg_t;

  typedef struct packed {
    logic lock;
    logic signed [NotchFreqW-1:0] freq;
    logic [TonePowerW-1:0] power;
    logic signed [ZeroReportW-1:0] zero_re;
    logic signed [ZeroReportW-1:0] zero_im;
  } notch_status_t;

endpackage
