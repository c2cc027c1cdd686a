// Multi-ported register file wrapper.
module kv_prf;
endmodule
