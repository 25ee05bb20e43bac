  // DECAY AND WALKER TESTS
  localparam string DECAY_TEST_NAMES = "";
