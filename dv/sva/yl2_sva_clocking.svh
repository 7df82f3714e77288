default clocking cb @(posedge clk);
endclocking
default disable iff (!rst_n);
