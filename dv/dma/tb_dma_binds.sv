bind tb_dma_top egb_model_dma_chk u_model_dma_chk (
    .fetch_eng_ready(eng_fetch_ready),
    .*
);
