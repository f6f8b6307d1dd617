typedef int (*op_fn)(int, int);

__attribute__((noinline)) static int add3(int a, int b) { return a + b + 3; }
__attribute__((noinline)) static int sub_shift(int a, int b) { return (a - b) >> 1; }
__attribute__((noinline)) static int mix(int a, int b) { return (a ^ (b << 3)) + (int)((unsigned)a >> 5); }

static op_fn table[3] = {add3, sub_shift, mix};

__attribute__((noinline)) static int fib(int n)
{
  if (n < 2) return n;
  return fib(n - 1) + fib(n - 2);
}

__attribute__((noinline)) static long gcd(long a, long b)
{
  return b == 0 ? a : gcd(b, a % b);
}

__attribute__((noinline)) static unsigned ackermann_small(unsigned m, unsigned n)
{
  if (m == 0) return n + 1;
  if (n == 0) return ackermann_small(m - 1, 1);
  return ackermann_small(m - 1, ackermann_small(m, n - 1));
}

int main(void)
{
  int v = 11;
  for (int i = 0; i < 12; i++) v = table[i % 3](v, i * 7 - 20);
  v += fib(9);
  v ^= (int)gcd(1071L * 13, 462L * 13);
  v += (int)ackermann_small(2, 2);
  return v & 0x7fffffff;
}
