[tasks]
pipe
record

[options]
pipe: mode prove
pipe: depth 6
record: mode bmc
--pycode-begin--
# Deep enough for a dump issued right after reset to close its update window
# and form its record, read from the stage numbers of the loop package.
import re
known = {}
for path in ["../../rtl/svr_pkg.sv", "../../rtl/loop/svr_loop_pkg.sv"]:
    for name, value in re.findall(r"localparam int unsigned (\w+) = ([\w\s+*-]+);", open(path).read()):
        try:
            known[name] = eval(value, {}, known)
        except NameError:
            pass
output("record: depth %d" % (known["StLast"] + 2))
--pycode-end--

[engines]
pipe: smtbmc yices
record: abc bmc3

[script]
pipe: read_slang -DFORMAL --top svr_loop_formal rtl/svr_pkg.sv rtl/common/svr_fifo.sv rtl/common/svr_ram_pkg.sv rtl/common/svr_ram_fill.sv rtl/common/svr_ram_2p.sv rtl/common/svr_mul.sv -F rtl/loop/svr_loop.f svr_loop_formal.sv
record: read_slang -DFORMAL -DLOOP_RECORD --top svr_loop_formal rtl/svr_pkg.sv rtl/common/svr_fifo.sv rtl/common/svr_ram_pkg.sv rtl/common/svr_ram_fill.sv rtl/common/svr_ram_2p.sv rtl/common/svr_mul.sv -F rtl/loop/svr_loop.f svr_loop_formal.sv
cutpoint w:u_loop.issue w:u_loop.issue_reseed w:u_loop.issue_channel w:u_loop.issue_select w:u_loop.issue_data w:u_loop.issue_clear w:u_loop.queue_empty w:u_loop.reseed_ready_o
cutpoint w:u_loop.u_filter.*_o w:u_loop.u_disc.*_o w:u_loop.u_regs.*_o
pipe: cutpoint w:u_loop.u_recorder.u_record.*_o
prep -top svr_loop_formal

[files]
rtl ../../rtl
svr_loop_formal.sv
