static volatile unsigned char bytes[40] = {3, 250, 7, 128, 0, 9, 200, 17, 255, 1,
                                           66, 99, 4, 4, 180, 12, 127, 129, 33, 2};

int main(void)
{
  unsigned long x = 0x9e3779b97f4a7c15UL;
  long score = 0;
  for (int i = 0; i < 160; i++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    unsigned b = bytes[i % 20];
    if ((x & 3) == 0) score += b;
    else if ((x & 3) == 1) score -= (long)(x >> 60);
    else if ((long)x < 0) score ^= i;
    else score += (b > 128) ? 5 : -3;
    if ((i & 7) == 7 && score > 1000) score >>= 1;
    if ((unsigned long)score < 20) score += 17;
    bytes[20 + (i % 20)] = (unsigned char)(score ^ b);
    switch (b & 3) {
      case 0: score += 1; break;
      case 1: score <<= 1; break;
      case 2: score = -score; break;
      default: score ^= 0x55; break;
    }
  }
  return (int)(score & 0x7fffffff);
}
