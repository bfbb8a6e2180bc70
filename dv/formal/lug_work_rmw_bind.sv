bind lug_work_rmw lug_work_rmw_props #(
    .Depth(Depth),
    .Width(Width)
) u_rmw_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rd_addr_i    (rd_addr_i),
    .rd_ok_o      (rd_ok_o),
    .rd_i         (rd_i),
    .rdata_o      (rdata_o),
    .wr_may_i     (wr_may_i),
    .wr_may_addr_i(wr_may_addr_i),
    .wr_i         (wr_i),
    .wr_addr_i    (wr_addr_i),
    .wr_data_i    (wr_data_i)
);
