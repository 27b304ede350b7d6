// The shot tagger unit testbench in the ADC build's configuration.
module tb_zq_shot_tagger_adc;
  import zq_pkg::*;

  tb_zq_shot_tagger #(.Cfg(ZqCfgAdc)) tb ();

endmodule
