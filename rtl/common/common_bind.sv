// Checker binds of the common wrappers, for simulation only
bind lfg_async_fifo lfg_async_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (.*);

bind lfg_hs_sync lfg_hs_sync_checker #(.WIDTH(WIDTH)) u_checker (.*);

bind lfg_ram_sp lfg_ram_sp_checker #(.DEPTH(DEPTH)) u_checker (.*);

bind lfg_ram_2p lfg_ram_2p_checker #(.DEPTH(DEPTH)) u_checker (.*);
