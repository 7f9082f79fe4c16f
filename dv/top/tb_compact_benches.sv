// Both benches of the compact top in one Verilator model, +BENCH names the one that runs
module tb_compact_benches;
  tb_compact u_smoke ();
  tb_compact_build u_build ();

  initial begin
    string name;
    if (!$value$plusargs("BENCH=%s", name) || !(name inside {"tb_compact", "tb_compact_build"}))
      $fatal(1, "+BENCH must name tb_compact or tb_compact_build");
  end
endmodule
