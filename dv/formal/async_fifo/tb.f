-f ${CTM_ROOT}/dv/formal/async_fifo/files.f
${CTM_ROOT}/dv/formal/async_fifo/tb_fv_async_fifo.sv
