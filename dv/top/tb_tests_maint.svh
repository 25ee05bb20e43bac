  // FLUSH AND ERROR TESTS
  localparam string MAINT_TEST_NAMES = "";
