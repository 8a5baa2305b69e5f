// Eight branches held unresolved behind two fences

#include "ysmt_test.h"

  TEST_BEGIN

  // The fences keep every branch in one stretch, and the second one keeps the
  // thread out of rename until the branches have completed. The test delays the
  // completion of every conditional branch of this thread.
  li a1, 1
  fence
  beq a1, zero, 1f
  beq a1, zero, 1f
  beq a1, zero, 1f
  beq a1, zero, 1f
  beq a1, zero, 1f
  beq a1, zero, 1f
  beq a1, zero, 1f
  beq a1, zero, 1f
1:
  fence
  addi a1, a1, 1

  TEST_PASS

  TEST_HOST_WORDS
