/* Calls between the C and SystemVerilog sides of the top-level testbench */

#ifndef SW_TB_DPI_H
#define SW_TB_DPI_H

/* The simulator builds these files as C++, so every call crossing DPI needs C linkage */
#ifdef __cplusplus
extern "C" {
#endif

/* Exported by tb_sw_prml_top, each call queues one step of the APB driver */
extern void sw_apb_write(int addr, int data);
extern void sw_apb_read(int addr, int expected, int check_mask);
extern void sw_apb_access(int write, int addr, int data, int strb, int prot, int check_mask,
                          int expect_err);
extern void sw_apb_timed_write(int clock, int addr, int data);
extern void sw_apb_idle(int cycles);
extern void sw_apb_reset(int cycles);
extern void sw_apb_expect_irq(int level);
extern void sw_tb_error(const char *message);

/* Imported by tb_sw_prml_top */
int sw_tb_config_open(const char *path);
void sw_tb_config_setup(void);
void sw_tb_config_timed(int clock);
int sw_tb_config_last_clock(void);
int sw_tb_reg_test(const char *name);
int sw_tb_reads_run(const char *path);

#ifdef __cplusplus
}
#endif

#endif
