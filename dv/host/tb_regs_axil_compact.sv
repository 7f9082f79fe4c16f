// Register block of the compact build: 24 channels, one band, no DMA, aiding or notch
module tb_regs_axil_compact;

  tb_regs_axil #(
      .NumChannels(24),
      .NumBands(1),
      .HasDma(1'b0),
      .HasAiding(1'b0),
      .HasNotch(1'b0)
  ) tb ();

endmodule
