interface ob_clk_if (
    input bit clk
);
endinterface
