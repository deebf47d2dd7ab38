-f rtl/hce_duplex.f
-f rtl/models/models.f
dv/accuracy/tb_accuracy.sv
