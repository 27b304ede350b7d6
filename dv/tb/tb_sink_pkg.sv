// Ready patterns of the frame sink, shared by the testbenches of both builds.
package tb_sink_pkg;

  typedef enum int {
    SinkAlways,
    SinkRandom,
    SinkBursts,
    SinkStall,
    SinkNever
  } sink_mode_e;

endpackage
