package lug_tb_cfg_pkg;

  import lug_pkg::*;

  // answers of requests posted with a tag arrive here, in the driver's
  // clocked process and in the cycle the response is sampled
  virtual class lug_tb_cfg_listener;
    pure virtual function void answer(int port, int tag, cfg_rsp_t rsp);
  endclass

endpackage
