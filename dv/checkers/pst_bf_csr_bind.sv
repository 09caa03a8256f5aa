// Checker binding for pst_bf_csr
bind pst_bf_csr pst_bf_csr_checker #(
    .ELEMENTS(ELEMENTS)
) u_pst_bf_csr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .csr_unit_job  (csr_unit_job),
    .csr_unit_start(csr_unit_start),
    .csr_seq_abort (csr_seq_abort),
    .seq_csr_done  (seq_csr_done),
    .irq           (irq),
    .job_level     (job_level),
    .done_level    (done_level),
    .staged_job_q  (staged_job_q),
    .push_decide   (push_decide),
    .job_push      (job_push),
    .push_refused  (push_refused),
    .done_pop      (done_pop),
    .job_start     (job_start),
    .busy_q        (busy_q),
    .irq_status    (irq_status),
    .irq_enable_q  (irq_enable_q),
    .clear_refused (clear_refused)
);
