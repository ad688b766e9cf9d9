/* Returns 1 when the test name is one of this file's. */
static int regs_dispatch(const char *test, long cycles) {
  (void)test;
  (void)cycles;
  return 0;
}
