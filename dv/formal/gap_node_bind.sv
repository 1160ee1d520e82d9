bind dfh_gap dfh_gap_node_props u_node_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_link_wr     (link_wr),
    .i_link_wr_node(link_wr_node),
    .i_link_wr_data(link_wr_data),
    .i_node_take   (node_take),
    .i_node        (node),
    .i_pop         (popped),
    .i_pop_queue   (popped_queue),
    .i_pop_anchor  (node_free_node),
    .i_pop_elem    (popped_elem)
);
