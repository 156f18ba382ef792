// ELF64 loader for the bench (DPI-C): reads the loadable segments, the entry point and the
// symbol table of a little-endian RISC-V executable. The SystemVerilog side copies the
// segments into its sparse memories word by word. Up to sixteen files may be open at once.
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#ifdef __cplusplus
extern "C" {
#endif

#define WH_ELF_MAX_FILES 16
#define WH_PT_LOAD 1
#define WH_SHT_SYMTAB 2

typedef struct {
  uint8_t *image;
  long size;
} wh_elf_file_t;

static wh_elf_file_t wh_elf_files[WH_ELF_MAX_FILES];

static uint64_t rd(const uint8_t *p, int n) {
  uint64_t v = 0;
  for (int i = n - 1; i >= 0; i--) v = (v << 8) | p[i];
  return v;
}

static const uint8_t *phdr(const wh_elf_file_t *f, int i) {
  return f->image + rd(f->image + 32, 8) + (uint64_t)i * rd(f->image + 54, 2);
}

static const uint8_t *shdr(const wh_elf_file_t *f, int i) {
  return f->image + rd(f->image + 40, 8) + (uint64_t)i * rd(f->image + 58, 2);
}

// Opens a file; returns its handle (0..3) or -1 when it is missing or not an RV64 ELF.
int wh_elf_open(const char *path) {
  int h = -1;
  for (int i = 0; i < WH_ELF_MAX_FILES; i++) {
    if (wh_elf_files[i].image == NULL) {
      h = i;
      break;
    }
  }
  FILE *fp = fopen(path, "rb");
  if (h < 0 || fp == NULL) {
    if (fp) fclose(fp);
    return -1;
  }
  fseek(fp, 0, SEEK_END);
  long size = ftell(fp);
  fseek(fp, 0, SEEK_SET);
  uint8_t *image = (uint8_t *)malloc(size > 64 ? size : 64);
  if (fread(image, 1, size, fp) != (size_t)size || size < 64 ||
      memcmp(image, "\177ELF", 4) != 0 || image[4] != 2 || image[5] != 1 ||
      rd(image + 18, 2) != 243) {
    fclose(fp);
    free(image);
    return -1;
  }
  fclose(fp);
  wh_elf_files[h].image = image;
  wh_elf_files[h].size = size;
  return h;
}

long long wh_elf_entry(int h) { return (long long)rd(wh_elf_files[h].image + 24, 8); }

int wh_elf_num_segments(int h) { return (int)rd(wh_elf_files[h].image + 56, 2); }

// Address of loadable segment i, or -1 when segment i is not loadable.
long long wh_elf_segment_addr(int h, int i) {
  const uint8_t *p = phdr(&wh_elf_files[h], i);
  if (rd(p, 4) != WH_PT_LOAD) return -1;
  return (long long)rd(p + 24, 8);
}

long long wh_elf_segment_memsz(int h, int i) {
  return (long long)rd(phdr(&wh_elf_files[h], i) + 40, 8);
}

// Eight bytes of segment i from byte offset off (little endian); zero past the file data.
long long wh_elf_segment_dword(int h, int i, long long off) {
  const wh_elf_file_t *f = &wh_elf_files[h];
  const uint8_t *p = phdr(f, i);
  uint64_t file_off = rd(p + 8, 8);
  uint64_t filesz = rd(p + 32, 8);
  uint64_t v = 0;
  for (int b = 7; b >= 0; b--) {
    uint64_t o = (uint64_t)off + b;
    uint8_t byte = 0;
    if (o < filesz && file_off + o < (uint64_t)f->size) byte = f->image[file_off + o];
    v = (v << 8) | byte;
  }
  return (long long)v;
}

// Value of a symbol, or 0 when the file has no such symbol.
long long wh_elf_symbol(int h, const char *name) {
  const wh_elf_file_t *f = &wh_elf_files[h];
  int shnum = (int)rd(f->image + 60, 2);
  for (int s = 0; s < shnum; s++) {
    const uint8_t *sh = shdr(f, s);
    if (rd(sh + 4, 4) != WH_SHT_SYMTAB) continue;
    const uint8_t *strtab_sh = shdr(f, (int)rd(sh + 40, 4));
    const char *strtab = (const char *)f->image + rd(strtab_sh + 24, 8);
    uint64_t off = rd(sh + 24, 8);
    uint64_t count = rd(sh + 32, 8) / 24;
    for (uint64_t k = 0; k < count; k++) {
      const uint8_t *sym = f->image + off + k * 24;
      if (strcmp(strtab + rd(sym, 4), name) == 0) return (long long)rd(sym + 8, 8);
    }
  }
  return 0;
}

// Wall-clock seconds, for the bench's simulation speed figure.
double wh_wall_seconds(void) {
  struct timespec ts;
  clock_gettime(CLOCK_MONOTONIC, &ts);
  return (double)ts.tv_sec + 1e-9 * (double)ts.tv_nsec;
}

#ifdef __cplusplus
}
#endif
