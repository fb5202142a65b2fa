# The small and cover tasks prove the whole miter in the small configuration
# (MTF_SMALL, 2 column pairs). At full size the whole miter did not finish
# its induction step, so the full tasks prove it one part at a time (part
# numbers in mutant_m03_miter.sv). A stage assumes only the part that feeds
# it, the outputs assume every other part, and the registers of an assumed
# part are cut to free values. The assumptions form a chain, never a loop.
[tasks]
small
cover
--pycode-begin--
for part in ["input"] + [f"stage{stage}" for stage in range(16)] + ["outputs"]:
  output(f"full_{part} full")
--pycode-end--
full_cover

[options]
small: mode prove
small: depth 2
cover: mode cover
cover: depth 8
full: mode prove
full: depth 1
full_cover: mode cover
full_cover: depth 5

[engines]
small: smtbmc yices
cover: smtbmc yices
full: smtbmc bitwuzla
full_cover: smtbmc bitwuzla

[script]
--pycode-begin--
# part 0 is the input register, part k + 1 stage k, part 17 the outputs
stages = 16
part = -1
cut = []
if task is not None and task.startswith("full_"):
  name = task[len("full_"):]
  if name == "input":
    part = 0
  elif name == "outputs":
    part = stages + 1
    cut = ["*_reg"]
  elif name == "cover":
    part = stages
  else:
    part = int(name[len("stage"):]) + 1
  if 1 < part <= stages:
    cut = [f"gen_stage[[]{part - 2}].*_reg"]
  elif part == 1:
    cut = ["in_*_reg", "page_reg"]
size = "" if part >= 0 else "-DMTF_SMALL "
output(f"read_slang {size}-G PART={part} --no-implicit-memories --top mutant_m03_miter "
       "mtf_ht_array.v mtf_ht_array_gate.v mutant_m03_miter.sv")
output("hierarchy -top mutant_m03_miter")
output("proc")
if cut:
  output("flatten")
  output("cutpoint " + " ".join(f"w:{copy}.{wires}" for copy in ["product", "mutant"] for wires in cut))
output("opt_clean")
output("setundef -undriven -anyseq")
output("setundef -anyseq")
output("opt_clean")
output("stat")
--pycode-end--

[files]
rtl/mtf_defs.vh
rtl/mtf_ht_array.v
build/mutants/eqy/M03/gate/mtf_ht_array_gate.v
dv/mutants/mutant_m03_miter.sv
