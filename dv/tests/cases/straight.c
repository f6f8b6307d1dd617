static volatile long slot[4];

// the store's data waits for the divide, so the younger load of its doubleword runs ahead
#define STORE_THEN_LOAD(i)                                                      \
  __asm__ volatile("div t0, %[num], %[den]\n\t"                                 \
                   "sd t0, 0(%[ptr])\n\t"                                       \
                   "ld t1, 0(%[ptr])\n\t"                                       \
                   "add %[acc], %[acc], t1\n\t"                                 \
                   : [acc] "+r"(acc)                                            \
                   : [num] "r"(num + (i)), [den] "r"(den), [ptr] "r"(&slot[i]) \
                   : "t0", "t1", "memory")

int main(void)
{
  long acc = 1;
  long num = 1000003;
  long den = 7;

  // more than 128 rows with no branch, so the first kill after reset meets a walk
  // pointer that has not moved since reset
  __asm__ volatile(".rept 400\n\taddi %0, %0, 3\n\t.endr" : "+r"(acc));

  STORE_THEN_LOAD(0);
  STORE_THEN_LOAD(1);
  STORE_THEN_LOAD(2);
  STORE_THEN_LOAD(3);

  for (int i = 0; i < 4; i++) acc ^= slot[i] << i;
  return (int)(acc & 0x7fffffff);
}
