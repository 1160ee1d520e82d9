rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/common/dfh_fifo.sv
rtl/dma/dfh_dma_pkg.sv
rtl/dma/dfh_dma_queue.sv
rtl/dma/dfh_dma_admit.sv
rtl/dma/dfh_dma_stage.sv
rtl/dma/dfh_dma_axi.sv
rtl/dma/dfh_dma_irq.sv
rtl/dma/dfh_dma_quiesce.sv
rtl/dma/dfh_dma.sv
dv/dma/tb_dfh_dma.sv
dv/formal/dfh_fifo_props.sv
dv/formal/fifo_bind.sv
