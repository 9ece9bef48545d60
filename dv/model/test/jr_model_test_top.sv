// Model self-test top

// Empty top: the simulator's C++ flow builds and links the model self-tests around it.
module jr_model_test_top;
endmodule
