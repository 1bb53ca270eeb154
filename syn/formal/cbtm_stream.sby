[tasks]
fifo4 tokens
fifo3 tokens
skid tokens
fiforam4 tokens
fiforam5 tokens
fiforam6 tokens
equiv4 equivalence
equiv5 equivalence
equiv6 equivalence

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
fifo4: read_slang -D FORMAL -G SKID=0 -G DEPTH=4 -G WIDTH=2 cbtm_fifo.sv cbtm_skid.sv cbtm_stream_formal.sv --top cbtm_stream_formal
fifo3: read_slang -D FORMAL -G SKID=0 -G DEPTH=3 -G WIDTH=2 cbtm_fifo.sv cbtm_skid.sv cbtm_stream_formal.sv --top cbtm_stream_formal
skid: read_slang -D FORMAL -G SKID=1 -G WIDTH=2 cbtm_fifo.sv cbtm_skid.sv cbtm_stream_formal.sv --top cbtm_stream_formal
fiforam4: read_slang -U SYNTHESIS -D FORMAL -G SKID=0 -G DEPTH=4 -G WIDTH=2 -G RAM_MIN_BITS=0 cbtm_ram_1r1w.sv cbtm_fifo_ram.sv cbtm_fifo.sv cbtm_skid.sv cbtm_stream_formal.sv --top cbtm_stream_formal
fiforam5: read_slang -U SYNTHESIS -D FORMAL -G SKID=0 -G DEPTH=5 -G WIDTH=2 -G RAM_MIN_BITS=0 cbtm_ram_1r1w.sv cbtm_fifo_ram.sv cbtm_fifo.sv cbtm_skid.sv cbtm_stream_formal.sv --top cbtm_stream_formal
fiforam6: read_slang -U SYNTHESIS -D FORMAL -G SKID=0 -G DEPTH=6 -G WIDTH=2 -G RAM_MIN_BITS=0 cbtm_ram_1r1w.sv cbtm_fifo_ram.sv cbtm_fifo.sv cbtm_skid.sv cbtm_stream_formal.sv --top cbtm_stream_formal
equiv4: read_slang -U SYNTHESIS -D FORMAL -G DEPTH=4 -G WIDTH=1 cbtm_ram_1r1w.sv cbtm_fifo_ram.sv cbtm_fifo.sv cbtm_fifo_equiv_formal.sv --top cbtm_fifo_equiv_formal
equiv5: read_slang -U SYNTHESIS -D FORMAL -G DEPTH=5 -G WIDTH=1 cbtm_ram_1r1w.sv cbtm_fifo_ram.sv cbtm_fifo.sv cbtm_fifo_equiv_formal.sv --top cbtm_fifo_equiv_formal
equiv6: read_slang -U SYNTHESIS -D FORMAL -G DEPTH=6 -G WIDTH=1 cbtm_ram_1r1w.sv cbtm_fifo_ram.sv cbtm_fifo.sv cbtm_fifo_equiv_formal.sv --top cbtm_fifo_equiv_formal
tokens: prep -top cbtm_stream_formal
equivalence: prep -top cbtm_fifo_equiv_formal

[files]
rtl/cbtm_fifo.sv
rtl/cbtm_fifo_ram.sv
rtl/cbtm_ram_1r1w.sv
rtl/cbtm_skid.sv
syn/formal/cbtm_stream_formal.sv
syn/formal/cbtm_fifo_equiv_formal.sv
