static unsigned char text[] = "The engine renames four micro-ops a cycle from one of two queues.";

static unsigned int crc32(const unsigned char *p, int n)
{
  unsigned int crc = 0xffffffffu;
  for (int i = 0; i < n; i++) {
    crc ^= p[i];
    for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1u));
  }
  return ~crc;
}

static unsigned int adler32(const unsigned char *p, int n)
{
  unsigned int a = 1;
  unsigned int b = 0;
  for (int i = 0; i < n; i++) {
    a = (a + p[i]) % 65521u;
    b = (b + a) % 65521u;
  }
  return (b << 16) | a;
}

static unsigned short fletcher16(const signed char *p, int n)
{
  unsigned short s1 = 0;
  unsigned short s2 = 0;
  for (int i = 0; i < n; i++) {
    s1 = (unsigned short)((s1 + (unsigned char)p[i]) % 255);
    s2 = (unsigned short)((s2 + s1) % 255);
  }
  return (unsigned short)((s2 << 8) | s1);
}

int main(void)
{
  int n = sizeof(text) - 1;
  unsigned int c = crc32(text, n);
  unsigned int a = adler32(text, n);
  unsigned short f = fletcher16((const signed char *)text, n);
  text[3] = (unsigned char)(c >> 24);
  text[9] = (unsigned char)f;
  return (int)((c ^ a ^ f ^ crc32(text, 16)) & 0x7fffffff);
}
