-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/dv/tb_async_fifo/tb_async_fifo_harness.sv
${CTM_ROOT}/dv/tb_async_fifo/tb_async_fifo.sv
