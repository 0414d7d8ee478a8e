// Conservation, visit and progress checks bound into the design
bind mgb_ingest mgb_conservation_sva #(
    .word_t (word_t),
    .block_t(block_t)
) u_conservation_sva (
    .*,
    .ring_write_i(we_q),
    .ring_word_i (write_word_q)
);
bind mgb_correlator mgb_visits_sva #(
    .NumChannels(NumChannels),
    .block_tag_t(block_tag_t),
    .ring_req_t (ring_req_t),
    .cg_load_t  (cg_load_t)
) u_visits_sva (.*);
bind mgb_correlator mgb_progress_sva #(
    .NumChannels(NumChannels),
    .block_tag_t(block_tag_t)
) u_progress_sva (.*);
