static long keys[24] = {41, -7, 1093, 0, 88, -3000, 17, 17, 256, -1, 9999, 3,
                        -42, 65536, 12, 7, -7, 500, 2, 1, -100000, 31, 64, 5};

static void insertion_sort(long *a, int n)
{
  for (int i = 1; i < n; i++) {
    long v = a[i];
    int j = i - 1;
    while (j >= 0 && a[j] > v) {
      a[j + 1] = a[j];
      j--;
    }
    a[j + 1] = v;
  }
}

static short halves[16] = {300, -2, 7, 7, -32768, 32767, 0, 19, -5, 1000, 44, -44, 3, 2, 1, 0};

static void bubble_sort(short *a, int n)
{
  for (int i = 0; i < n - 1; i++)
    for (int j = 0; j < n - 1 - i; j++)
      if (a[j] > a[j + 1]) {
        short t = a[j];
        a[j] = a[j + 1];
        a[j + 1] = t;
      }
}

int main(void)
{
  long sum = 0;
  insertion_sort(keys, 24);
  bubble_sort(halves, 16);
  for (int i = 0; i < 24; i++) sum = sum * 3 + keys[i];
  for (int i = 0; i < 16; i++) sum ^= (long)halves[i] << (i & 7);
  return (int)(sum & 0x7fffffff);
}
