# Every abort of the frame sequencer ends within its bound once the memory port and the post
# units are idle, for all inputs
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D HR_FORMAL -f rtl/hr.f -f rtl/sva/hr_sva.f --top hr_frame_seq
prep -top hr_frame_seq

[files]
rtl ../../rtl
