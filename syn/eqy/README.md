# Mutant equivalence checks

`mutant_eqy.py` copies `rtl/` to `build/eqy/<id>/rtl`, applies one mutant of
`dv/mutants/mutants.tsv` to the copy and runs eqy on a module of both copies at `SIZE_SMALL`. The
RAM wrappers are replaced by the black boxes in `afa_ram_boxes.sv`, so the proof covers the logic
around the memories and not the memory arrays. Checker files are left out. The script exits with
0 only when eqy proves every partition equivalent.

Name the module that holds the mutated line, or one above it. A top with interface ports needs
`--allow-toplevel-iface-ports` in `--size`, or you can use the unit testbench wrapper and its file
list (`--files`). With `--equiv` the script runs the Yosys `equiv_make`, `equiv_simple` and
`equiv_induct` passes in one process instead of eqy. On the reduced ingress buffer and request
builder, eqy splits the design into tens of thousands of partitions and takes far longer, so use
`--equiv` there.

```
python syn/eqy/mutant_eqy.py m21 afa_csr_core --equiv
python syn/eqy/mutant_eqy.py m20 afa_req_build --equiv --size "-G SZ=afa_pkg::SIZE_SMALL --allow-toplevel-iface-ports"
python syn/eqy/mutant_eqy.py m27 afa_ibuf_data --equiv
python syn/eqy/mutant_eqy.py m18 afa_reorder_slice --equiv --files dv/unit/reorder/afa_reorder_tb.f
```

Slang rejects a constant select past the end of a vector by default, although the language defines
it (a write is ignored and a read returns X). The mutated copy is therefore read with those errors
turned into warnings. Note that such a mutant does not elaborate in the normal slang and Yosys flow.

## Results

| Mutant | Mutated line | Top | Proven equal signals | Result |
|--------|--------------|-----|----------------------|--------|
| m18 | `rtl/afa_reorder_slice.sv:131`, cast to `RELEASE_PTR_W - 1` bits | `afa_reorder_slice` | 57,678 | equivalent |
| m20 | `rtl/afa_req_build.sv:185`, loop to `i <= 8` | `afa_req_build` | 7,095 | equivalent |
| m21 | `rtl/afa_csr_core.sv:136`, loop to `byte_index <= 4` | `afa_csr_core` | 899 | equivalent |
| m27 | `rtl/afa_ibuf_data.sv:98`, loop to `w <= ROW_WORDS` | `afa_ibuf_data` | 30,786 | equivalent |
| m29 | `rtl/afa_csr_core.sv:217`, `bridge_ack <= 1'b0` | `afa_csr_core` | 1 unproven | not equivalent, as expected |

m21 was also proven with eqy (sby strategy, bit-level partitions) in four minutes.
