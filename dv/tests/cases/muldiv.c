static volatile long sv[] = {0, 1, -1, 2, -2, 7, -7, 0x7fffffffffffffffL,
                             (long)0x8000000000000000UL, 0x123456789abcdefL, -0x5555555555L,
                             0x7fffffff, -0x80000000L, 0x80000000L, 0xffffffffL, 3};
static volatile long out[64];

__attribute__((noinline)) static long mulh(long a, long b)
{
  return (long)(((__int128)a * b) >> 64);
}

__attribute__((noinline)) static unsigned long mulhu(unsigned long a, unsigned long b)
{
  return (unsigned long)(((unsigned __int128)a * b) >> 64);
}

__attribute__((noinline)) static long mulhsu(long a, unsigned long b)
{
  return (long)(((__int128)a * (unsigned __int128)b) >> 64);
}

int main(void)
{
  int n = sizeof(sv) / sizeof(sv[0]);
  long acc = 0;
  int k = 0;
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j += 3) {
      long a = sv[i];
      long b = sv[j];
      int a32 = (int)a;
      int b32 = (int)b;
      acc += a * b;
      acc ^= mulh(a, b) + (long)mulhu((unsigned long)a, (unsigned long)b) + mulhsu(a, (unsigned long)b);
      acc += a / b + a % b;
      acc ^= (long)((unsigned long)a / (unsigned long)b) - (long)((unsigned long)a % (unsigned long)b);
      acc += a32 * b32 + a32 / b32 + a32 % b32;
      acc ^= (long)((unsigned)a32 / (unsigned)b32) + (long)((unsigned)a32 % (unsigned)b32);
      out[k++ & 63] = acc;
    }
  }
  return (int)(acc & 0x7fffffff);
}
