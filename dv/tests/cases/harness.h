// Helpers shared by the test programs

#define MSTATUS_MPP_MASK 0x1800
#define MSTATUS_MPP_S 0x0800
#define MSTATUS_FS 0x2000

// PTE bits
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE_KERNEL (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

#define SYS_EXIT 93

// Stop with success, from any privilege
#define PASS \
  li a0, 0; \
  li a7, SYS_EXIT; \
  ecall

#define FAIL(code) \
  li a0, code; \
  li a7, SYS_EXIT; \
  ecall

// Let the next trap resume at label instead of failing or skipping
#define RESUME_AT(label) \
  la t6, label; \
  la t5, trap_resume; \
  sd t6, 0(t5)
