// Proof properties of the async FIFO, bound into every instance for simulation
bind bk_async_fifo bk_async_fifo_checker #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_formal_checker (.*);
