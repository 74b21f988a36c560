	.file	"sch_tb_cases.cpp"
	.text
	.type	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_, @function
_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_:
.LFB4902:
	.cfi_startproc
	subq	$48, %rsp
	.cfi_def_cfa_offset 56
	movdqu	(%rdi), %xmm1
	movaps	%xmm1, -120(%rsp)
	movdqu	16(%rdi), %xmm2
	movaps	%xmm2, -104(%rsp)
	movdqu	32(%rdi), %xmm3
	movaps	%xmm3, -88(%rsp)
	movdqu	48(%rdi), %xmm4
	movaps	%xmm4, -72(%rsp)
	movdqu	64(%rdi), %xmm5
	movaps	%xmm5, -56(%rsp)
	movdqu	80(%rdi), %xmm6
	movaps	%xmm6, -40(%rsp)
	movdqu	96(%rdi), %xmm7
	movaps	%xmm7, -24(%rsp)
	movdqu	112(%rdi), %xmm1
	movaps	%xmm1, -8(%rsp)
	movdqu	128(%rdi), %xmm2
	movaps	%xmm2, 8(%rsp)
	movl	144(%rdi), %eax
	movl	%eax, 24(%rsp)
	movl	4(%rdi), %ecx
	leaq	-148(%rdi), %rax
	cmpl	-144(%rdi), %ecx
	jge	.L2
.L3:
	movq	%rax, %rdi
	movdqu	(%rax), %xmm0
	movups	%xmm0, 148(%rax)
	movdqu	16(%rax), %xmm1
	movups	%xmm1, 164(%rax)
	movdqu	32(%rax), %xmm2
	movups	%xmm2, 180(%rax)
	movdqu	48(%rax), %xmm3
	movups	%xmm3, 196(%rax)
	movdqu	64(%rax), %xmm4
	movups	%xmm4, 212(%rax)
	movdqu	80(%rax), %xmm5
	movups	%xmm5, 228(%rax)
	movdqu	96(%rax), %xmm6
	movups	%xmm6, 244(%rax)
	movdqu	112(%rax), %xmm7
	movups	%xmm7, 260(%rax)
	movdqu	128(%rax), %xmm0
	movups	%xmm0, 276(%rax)
	movl	144(%rax), %edx
	movl	%edx, 292(%rax)
	subq	$148, %rax
	cmpl	%ecx, 4(%rax)
	jg	.L3
.L2:
	movdqa	-120(%rsp), %xmm3
	movups	%xmm3, (%rdi)
	movdqa	-104(%rsp), %xmm4
	movups	%xmm4, 16(%rdi)
	movdqa	-88(%rsp), %xmm5
	movups	%xmm5, 32(%rdi)
	movdqa	-72(%rsp), %xmm6
	movups	%xmm6, 48(%rdi)
	movdqa	-56(%rsp), %xmm7
	movups	%xmm7, 64(%rdi)
	movdqa	-40(%rsp), %xmm1
	movups	%xmm1, 80(%rdi)
	movdqa	-24(%rsp), %xmm2
	movups	%xmm2, 96(%rdi)
	movdqa	-8(%rsp), %xmm3
	movups	%xmm3, 112(%rdi)
	movdqa	8(%rsp), %xmm4
	movups	%xmm4, 128(%rdi)
	movl	24(%rsp), %eax
	movl	%eax, 144(%rdi)
	addq	$48, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4902:
	.size	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_, .-_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_
	.type	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_, @function
_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_:
.LFB4940:
	.cfi_startproc
	subq	$48, %rsp
	.cfi_def_cfa_offset 56
	movdqu	(%rdi), %xmm1
	movaps	%xmm1, -120(%rsp)
	movdqu	16(%rdi), %xmm2
	movaps	%xmm2, -104(%rsp)
	movdqu	32(%rdi), %xmm3
	movaps	%xmm3, -88(%rsp)
	movdqu	48(%rdi), %xmm4
	movaps	%xmm4, -72(%rsp)
	movdqu	64(%rdi), %xmm5
	movaps	%xmm5, -56(%rsp)
	movdqu	80(%rdi), %xmm6
	movaps	%xmm6, -40(%rsp)
	movdqu	96(%rdi), %xmm7
	movaps	%xmm7, -24(%rsp)
	movdqu	112(%rdi), %xmm1
	movaps	%xmm1, -8(%rsp)
	movdqu	128(%rdi), %xmm2
	movaps	%xmm2, 8(%rsp)
	movl	144(%rdi), %eax
	movl	%eax, 24(%rsp)
	movl	(%rdi), %ecx
	movl	4(%rdi), %esi
	jmp	.L7
.L11:
	cmpl	-144(%rdi), %esi
	jge	.L9
.L8:
	movdqu	-148(%rax), %xmm0
	movups	%xmm0, (%rax)
	movdqu	-132(%rax), %xmm1
	movups	%xmm1, 16(%rax)
	movdqu	-116(%rax), %xmm2
	movups	%xmm2, 32(%rax)
	movdqu	-100(%rax), %xmm3
	movups	%xmm3, 48(%rax)
	movdqu	-84(%rax), %xmm4
	movups	%xmm4, 64(%rax)
	movdqu	-68(%rax), %xmm5
	movups	%xmm5, 80(%rax)
	movdqu	-52(%rax), %xmm6
	movups	%xmm6, 96(%rax)
	movdqu	-36(%rax), %xmm7
	movups	%xmm7, 112(%rax)
	movdqu	-20(%rax), %xmm0
	movups	%xmm0, 128(%rax)
	movl	-4(%rax), %edx
	movl	%edx, 144(%rax)
	subq	$148, %rdi
.L7:
	movq	%rdi, %rax
	movl	-148(%rdi), %edx
	cmpl	%ecx, %edx
	jg	.L8
	je	.L11
.L9:
	movdqa	-120(%rsp), %xmm3
	movups	%xmm3, (%rax)
	movdqa	-104(%rsp), %xmm4
	movups	%xmm4, 16(%rax)
	movdqa	-88(%rsp), %xmm5
	movups	%xmm5, 32(%rax)
	movdqa	-72(%rsp), %xmm6
	movups	%xmm6, 48(%rax)
	movdqa	-56(%rsp), %xmm7
	movups	%xmm7, 64(%rax)
	movdqa	-40(%rsp), %xmm0
	movups	%xmm0, 80(%rax)
	movdqa	-24(%rsp), %xmm1
	movups	%xmm1, 96(%rax)
	movdqa	-8(%rsp), %xmm2
	movups	%xmm2, 112(%rax)
	movdqa	8(%rsp), %xmm3
	movups	%xmm3, 128(%rax)
	movl	24(%rsp), %edx
	movl	%edx, 144(%rax)
	addq	$48, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4940:
	.size	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_, .-_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_
	.type	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_SJ_T1_T2_, @function
_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_SJ_T1_T2_:
.LFB4996:
	.cfi_startproc
	subq	$48, %rsp
	.cfi_def_cfa_offset 56
	movq	%rdx, %r10
	leaq	-1(%rdx), %rax
	movq	%rax, %r9
	shrq	$63, %r9
	addq	%rax, %r9
	sarq	%r9
	cmpq	%r9, %rsi
	jge	.L13
	movq	%rsi, %rcx
	jmp	.L15
.L21:
	movq	%rax, %rcx
.L15:
	leaq	1(%rcx), %rdx
	leaq	(%rdx,%rdx), %r8
	leaq	-1(%r8), %rax
	leaq	(%rax,%rax,8), %r11
	leaq	(%rax,%r11,4), %r11
	salq	$4, %rdx
	addq	%r8, %rdx
	leaq	(%r8,%rdx,4), %rdx
	movl	4(%rdi,%rdx,4), %edx
	cmpl	%edx, 4(%rdi,%r11,4)
	cmovle	%r8, %rax
	leaq	(%rcx,%rcx,8), %rdx
	leaq	(%rcx,%rdx,4), %rdx
	leaq	(%rdi,%rdx,4), %rdx
	leaq	(%rax,%rax,8), %rcx
	leaq	(%rax,%rcx,4), %rcx
	leaq	(%rdi,%rcx,4), %rcx
	movdqu	(%rcx), %xmm1
	movups	%xmm1, (%rdx)
	movdqu	16(%rcx), %xmm2
	movups	%xmm2, 16(%rdx)
	movdqu	32(%rcx), %xmm3
	movups	%xmm3, 32(%rdx)
	movdqu	48(%rcx), %xmm4
	movups	%xmm4, 48(%rdx)
	movdqu	64(%rcx), %xmm5
	movups	%xmm5, 64(%rdx)
	movdqu	80(%rcx), %xmm6
	movups	%xmm6, 80(%rdx)
	movdqu	96(%rcx), %xmm7
	movups	%xmm7, 96(%rdx)
	movdqu	112(%rcx), %xmm1
	movups	%xmm1, 112(%rdx)
	movdqu	128(%rcx), %xmm2
	movups	%xmm2, 128(%rdx)
	movl	144(%rcx), %ecx
	movl	%ecx, 144(%rdx)
	cmpq	%r9, %rax
	jl	.L21
	testb	$1, %r10b
	jne	.L16
.L19:
	subq	$2, %r10
	movq	%r10, %rdx
	shrq	$63, %rdx
	addq	%r10, %rdx
	sarq	%rdx
	cmpq	%rax, %rdx
	je	.L27
.L16:
	movdqu	56(%rsp), %xmm6
	movaps	%xmm6, -120(%rsp)
	movdqu	72(%rsp), %xmm7
	movaps	%xmm7, -104(%rsp)
	movdqu	88(%rsp), %xmm0
	movaps	%xmm0, -88(%rsp)
	movdqu	104(%rsp), %xmm6
	movaps	%xmm6, -72(%rsp)
	movdqu	120(%rsp), %xmm7
	movaps	%xmm7, -56(%rsp)
	movdqu	136(%rsp), %xmm3
	movaps	%xmm3, -40(%rsp)
	movdqu	152(%rsp), %xmm4
	movaps	%xmm4, -24(%rsp)
	movdqu	168(%rsp), %xmm5
	movaps	%xmm5, -8(%rsp)
	movdqu	184(%rsp), %xmm0
	movaps	%xmm0, 8(%rsp)
	movl	200(%rsp), %edx
	movl	%edx, 24(%rsp)
	movl	60(%rsp), %r8d
	leaq	-1(%rax), %rdx
	movq	%rdx, %rcx
	shrq	$63, %rcx
	addq	%rdx, %rcx
	sarq	%rcx
	cmpq	%rsi, %rax
	jg	.L18
	jmp	.L17
.L23:
	movq	%rsi, %rax
	jmp	.L19
.L27:
	leaq	1(%rax,%rax), %rcx
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,4), %rax
	leaq	(%rdi,%rax,4), %rax
	leaq	(%rcx,%rcx,8), %rdx
	leaq	(%rcx,%rdx,4), %rdx
	leaq	(%rdi,%rdx,4), %rdx
	movdqu	(%rdx), %xmm6
	movups	%xmm6, (%rax)
	movdqu	16(%rdx), %xmm7
	movups	%xmm7, 16(%rax)
	movdqu	32(%rdx), %xmm3
	movups	%xmm3, 32(%rax)
	movdqu	48(%rdx), %xmm4
	movups	%xmm4, 48(%rax)
	movdqu	64(%rdx), %xmm5
	movups	%xmm5, 64(%rax)
	movdqu	80(%rdx), %xmm6
	movups	%xmm6, 80(%rax)
	movdqu	96(%rdx), %xmm7
	movups	%xmm7, 96(%rax)
	movdqu	112(%rdx), %xmm3
	movups	%xmm3, 112(%rax)
	movdqu	128(%rdx), %xmm4
	movups	%xmm4, 128(%rax)
	movl	144(%rdx), %edx
	movl	%edx, 144(%rax)
	movq	%rcx, %rax
	jmp	.L16
.L22:
	movq	%rdx, %rcx
.L18:
	leaq	(%rcx,%rcx,8), %rdx
	leaq	(%rcx,%rdx,4), %rdx
	leaq	(%rdi,%rdx,4), %rdx
	cmpl	4(%rdx), %r8d
	jle	.L17
	leaq	(%rax,%rax,8), %r9
	leaq	(%rax,%r9,4), %rax
	leaq	(%rdi,%rax,4), %rax
	movdqu	(%rdx), %xmm0
	movups	%xmm0, (%rax)
	movdqu	16(%rdx), %xmm1
	movups	%xmm1, 16(%rax)
	movdqu	32(%rdx), %xmm2
	movups	%xmm2, 32(%rax)
	movdqu	48(%rdx), %xmm3
	movups	%xmm3, 48(%rax)
	movdqu	64(%rdx), %xmm4
	movups	%xmm4, 64(%rax)
	movdqu	80(%rdx), %xmm5
	movups	%xmm5, 80(%rax)
	movdqu	96(%rdx), %xmm6
	movups	%xmm6, 96(%rax)
	movdqu	112(%rdx), %xmm7
	movups	%xmm7, 112(%rax)
	movdqu	128(%rdx), %xmm0
	movups	%xmm0, 128(%rax)
	movl	144(%rdx), %edx
	movl	%edx, 144(%rax)
	leaq	-1(%rcx), %rdx
	movq	%rdx, %rax
	shrq	$63, %rax
	addq	%rdx, %rax
	sarq	%rax
	movq	%rax, %rdx
	movq	%rcx, %rax
	cmpq	%rcx, %rsi
	jl	.L22
.L17:
	movl	%r8d, -116(%rsp)
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,4), %rax
	leaq	(%rdi,%rax,4), %rax
	movdqa	-120(%rsp), %xmm3
	movups	%xmm3, (%rax)
	movdqa	-104(%rsp), %xmm4
	movups	%xmm4, 16(%rax)
	movdqa	-88(%rsp), %xmm5
	movups	%xmm5, 32(%rax)
	movdqa	-72(%rsp), %xmm6
	movups	%xmm6, 48(%rax)
	movdqa	-56(%rsp), %xmm7
	movups	%xmm7, 64(%rax)
	movdqa	-40(%rsp), %xmm0
	movups	%xmm0, 80(%rax)
	movdqa	-24(%rsp), %xmm3
	movups	%xmm3, 96(%rax)
	movdqa	-8(%rsp), %xmm4
	movups	%xmm4, 112(%rax)
	movdqa	8(%rsp), %xmm5
	movups	%xmm5, 128(%rax)
	movl	24(%rsp), %edx
	movl	%edx, 144(%rax)
	addq	$48, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L13:
	.cfi_restore_state
	testb	$1, %dl
	je	.L23
	movdqu	56(%rsp), %xmm5
	movaps	%xmm5, -120(%rsp)
	movdqu	72(%rsp), %xmm0
	movaps	%xmm0, -104(%rsp)
	movdqu	88(%rsp), %xmm5
	movaps	%xmm5, -88(%rsp)
	movdqu	104(%rsp), %xmm0
	movaps	%xmm0, -72(%rsp)
	movdqu	120(%rsp), %xmm5
	movaps	%xmm5, -56(%rsp)
	movdqu	136(%rsp), %xmm6
	movaps	%xmm6, -40(%rsp)
	movdqu	152(%rsp), %xmm7
	movaps	%xmm7, -24(%rsp)
	movdqu	168(%rsp), %xmm0
	movaps	%xmm0, -8(%rsp)
	movdqu	184(%rsp), %xmm5
	movaps	%xmm5, 8(%rsp)
	movl	200(%rsp), %eax
	movl	%eax, 24(%rsp)
	movl	60(%rsp), %r8d
	movq	%rsi, %rax
	jmp	.L17
	.cfi_endproc
.LFE4996:
	.size	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_SJ_T1_T2_, .-_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_SJ_T1_T2_
	.type	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_, @function
_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_:
.LFB5014:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$48, %rsp
	.cfi_def_cfa_offset 72
	movq	%rsi, %r10
	movq	%rdx, %rbx
	leaq	-1(%rdx), %rax
	movq	%rax, %r11
	shrq	$63, %r11
	addq	%rax, %r11
	sarq	%r11
	cmpq	%r11, %rsi
	jge	.L29
	movq	%rsi, %rdx
	jmp	.L31
.L47:
	movl	4(%r9), %eax
	cmpl	%eax, 4(%rbp)
	cmovge	%rsi, %rcx
.L30:
	leaq	(%rdx,%rdx,8), %rax
	leaq	(%rdx,%rax,4), %rax
	leaq	(%rdi,%rax,4), %rax
	leaq	(%rcx,%rcx,8), %rdx
	leaq	(%rcx,%rdx,4), %rdx
	leaq	(%rdi,%rdx,4), %rdx
	movdqu	(%rdx), %xmm0
	movups	%xmm0, (%rax)
	movdqu	16(%rdx), %xmm1
	movups	%xmm1, 16(%rax)
	movdqu	32(%rdx), %xmm2
	movups	%xmm2, 32(%rax)
	movdqu	48(%rdx), %xmm3
	movups	%xmm3, 48(%rax)
	movdqu	64(%rdx), %xmm4
	movups	%xmm4, 64(%rax)
	movdqu	80(%rdx), %xmm5
	movups	%xmm5, 80(%rax)
	movdqu	96(%rdx), %xmm6
	movups	%xmm6, 96(%rax)
	movdqu	112(%rdx), %xmm7
	movups	%xmm7, 112(%rax)
	movdqu	128(%rdx), %xmm0
	movups	%xmm0, 128(%rax)
	movl	144(%rdx), %edx
	movl	%edx, 144(%rax)
	cmpq	%r11, %rcx
	jge	.L46
	movq	%rcx, %rdx
.L31:
	leaq	1(%rdx), %rax
	leaq	(%rax,%rax), %rsi
	leaq	-1(%rsi), %rcx
	leaq	(%rcx,%rcx,8), %r8
	leaq	(%rcx,%r8,4), %r8
	leaq	(%rdi,%r8,4), %r9
	salq	$4, %rax
	addq	%rsi, %rax
	leaq	(%rsi,%rax,4), %rax
	leaq	(%rdi,%rax,4), %rbp
	movl	0(%rbp), %eax
	movl	(%r9), %r8d
	cmpl	%eax, %r8d
	jg	.L30
	je	.L47
	movq	%rsi, %rcx
	jmp	.L30
.L46:
	testb	$1, %bl
	je	.L36
.L32:
	movdqu	72(%rsp), %xmm7
	movaps	%xmm7, -120(%rsp)
	movdqu	88(%rsp), %xmm1
	movaps	%xmm1, -104(%rsp)
	movdqu	104(%rsp), %xmm2
	movaps	%xmm2, -88(%rsp)
	movdqu	120(%rsp), %xmm7
	movaps	%xmm7, -72(%rsp)
	movdqu	136(%rsp), %xmm3
	movaps	%xmm3, -56(%rsp)
	movdqu	152(%rsp), %xmm4
	movaps	%xmm4, -40(%rsp)
	movdqu	168(%rsp), %xmm5
	movaps	%xmm5, -24(%rsp)
	movdqu	184(%rsp), %xmm6
	movaps	%xmm6, -8(%rsp)
	movdqu	200(%rsp), %xmm1
	movaps	%xmm1, 8(%rsp)
	movl	216(%rsp), %eax
	movl	%eax, 24(%rsp)
	movl	72(%rsp), %r8d
	movl	76(%rsp), %r9d
	leaq	-1(%rcx), %rax
	movq	%rax, %rdx
	shrq	$63, %rdx
	addq	%rax, %rdx
	sarq	%rdx
	cmpq	%r10, %rcx
	jg	.L33
	jmp	.L34
.L48:
	cmpl	4(%rax), %r9d
	jle	.L34
.L35:
	leaq	(%rcx,%rcx,8), %rsi
	leaq	(%rcx,%rsi,4), %rcx
	leaq	(%rdi,%rcx,4), %rcx
	movdqu	(%rax), %xmm1
	movups	%xmm1, (%rcx)
	movdqu	16(%rax), %xmm2
	movups	%xmm2, 16(%rcx)
	movdqu	32(%rax), %xmm3
	movups	%xmm3, 32(%rcx)
	movdqu	48(%rax), %xmm4
	movups	%xmm4, 48(%rcx)
	movdqu	64(%rax), %xmm5
	movups	%xmm5, 64(%rcx)
	movdqu	80(%rax), %xmm6
	movups	%xmm6, 80(%rcx)
	movdqu	96(%rax), %xmm7
	movups	%xmm7, 96(%rcx)
	movdqu	112(%rax), %xmm1
	movups	%xmm1, 112(%rcx)
	movdqu	128(%rax), %xmm2
	movups	%xmm2, 128(%rcx)
	movl	144(%rax), %eax
	movl	%eax, 144(%rcx)
	leaq	-1(%rdx), %rcx
	movq	%rcx, %rax
	shrq	$63, %rax
	addq	%rcx, %rax
	sarq	%rax
	movq	%rdx, %rcx
	cmpq	%rdx, %r10
	jge	.L34
	movq	%rax, %rdx
.L33:
	leaq	(%rdx,%rdx,8), %rax
	leaq	(%rdx,%rax,4), %rax
	leaq	(%rdi,%rax,4), %rax
	movl	(%rax), %esi
	cmpl	%esi, %r8d
	jg	.L35
	je	.L48
.L34:
	movl	%r8d, -120(%rsp)
	movl	%r9d, -116(%rsp)
	leaq	(%rcx,%rcx,8), %rax
	leaq	(%rcx,%rax,4), %rax
	leaq	(%rdi,%rax,4), %rax
	movdqa	-120(%rsp), %xmm3
	movups	%xmm3, (%rax)
	movdqa	-104(%rsp), %xmm4
	movups	%xmm4, 16(%rax)
	movdqa	-88(%rsp), %xmm5
	movups	%xmm5, 32(%rax)
	movdqa	-72(%rsp), %xmm6
	movups	%xmm6, 48(%rax)
	movdqa	-56(%rsp), %xmm7
	movups	%xmm7, 64(%rax)
	movdqa	-40(%rsp), %xmm3
	movups	%xmm3, 80(%rax)
	movdqa	-24(%rsp), %xmm4
	movups	%xmm4, 96(%rax)
	movdqa	-8(%rsp), %xmm5
	movups	%xmm5, 112(%rax)
	movdqa	8(%rsp), %xmm6
	movups	%xmm6, 128(%rax)
	movl	24(%rsp), %edx
	movl	%edx, 144(%rax)
	addq	$48, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L49:
	.cfi_restore_state
	movdqu	72(%rsp), %xmm6
	movaps	%xmm6, -120(%rsp)
	movdqu	88(%rsp), %xmm6
	movaps	%xmm6, -104(%rsp)
	movdqu	104(%rsp), %xmm6
	movaps	%xmm6, -88(%rsp)
	movdqu	120(%rsp), %xmm2
	movaps	%xmm2, -72(%rsp)
	movdqu	136(%rsp), %xmm6
	movaps	%xmm6, -56(%rsp)
	movdqu	152(%rsp), %xmm7
	movaps	%xmm7, -40(%rsp)
	movdqu	168(%rsp), %xmm2
	movaps	%xmm2, -24(%rsp)
	movdqu	184(%rsp), %xmm6
	movaps	%xmm6, -8(%rsp)
	movdqu	200(%rsp), %xmm3
	movaps	%xmm3, 8(%rsp)
	movl	216(%rsp), %eax
	movl	%eax, 24(%rsp)
	movl	72(%rsp), %r8d
	movl	76(%rsp), %r9d
	movq	%r10, %rcx
	jmp	.L34
.L29:
	movq	%rsi, %rcx
	testb	$1, %dl
	jne	.L49
.L36:
	subq	$2, %rbx
	movq	%rbx, %rax
	shrq	$63, %rax
	addq	%rbx, %rax
	sarq	%rax
	cmpq	%rcx, %rax
	jne	.L32
	leaq	1(%rcx,%rcx), %rsi
	leaq	(%rcx,%rcx,8), %rax
	leaq	(%rcx,%rax,4), %rax
	leaq	(%rdi,%rax,4), %rax
	leaq	(%rsi,%rsi,8), %rdx
	leaq	(%rsi,%rdx,4), %rdx
	leaq	(%rdi,%rdx,4), %rdx
	movdqu	(%rdx), %xmm2
	movups	%xmm2, (%rax)
	movdqu	16(%rdx), %xmm2
	movups	%xmm2, 16(%rax)
	movdqu	32(%rdx), %xmm2
	movups	%xmm2, 32(%rax)
	movdqu	48(%rdx), %xmm2
	movups	%xmm2, 48(%rax)
	movdqu	64(%rdx), %xmm2
	movups	%xmm2, 64(%rax)
	movdqu	80(%rdx), %xmm7
	movups	%xmm7, 80(%rax)
	movdqu	96(%rdx), %xmm3
	movups	%xmm3, 96(%rax)
	movdqu	112(%rdx), %xmm4
	movups	%xmm4, 112(%rax)
	movdqu	128(%rdx), %xmm5
	movups	%xmm5, 128(%rax)
	movl	144(%rdx), %edx
	movl	%edx, 144(%rax)
	movq	%rsi, %rcx
	jmp	.L32
	.cfi_endproc
.LFE5014:
	.size	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_, .-_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_
	.type	_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_T1_, @function
_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_T1_:
.LFB4619:
	.cfi_startproc
	movq	%rsi, %rax
	subq	%rdi, %rax
	cmpq	$2368, %rax
	jle	.L84
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$184, %rsp
	.cfi_def_cfa_offset 240
	movq	%rdi, %r13
	testq	%rdx, %rdx
	je	.L73
	movq	%rdx, %rbx
	movq	%rdi, %r14
	jmp	.L53
.L84:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	.cfi_restore 15
	ret
.L86:
	.cfi_def_cfa_offset 240
	.cfi_offset 3, -56
	.cfi_offset 6, -48
	.cfi_offset 12, -40
	.cfi_offset 13, -32
	.cfi_offset 14, -24
	.cfi_offset 15, -16
	movq	%r14, %r13
	sarq	$2, %rax
	movabsq	$1495681951922396077, %rdx
	imulq	%rdx, %rax
	movq	%rax, %r14
.L74:
	leaq	-2(%r14), %rdx
	movq	%rdx, %rax
	shrq	$63, %rax
	addq	%rdx, %rax
	sarq	%rax
	movq	%rax, %r12
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,4), %rax
	leaq	0(%r13,%rax,4), %rbx
	jmp	.L57
.L54:
	subq	$1, %r12
.L57:
	movdqu	(%rbx), %xmm10
	movaps	%xmm10, 16(%rsp)
	movdqu	16(%rbx), %xmm8
	movaps	%xmm8, 32(%rsp)
	movdqu	32(%rbx), %xmm6
	movaps	%xmm6, 48(%rsp)
	movdqu	48(%rbx), %xmm4
	movaps	%xmm4, 64(%rsp)
	movdqu	64(%rbx), %xmm2
	movaps	%xmm2, 80(%rsp)
	movdqu	80(%rbx), %xmm0
	movaps	%xmm0, 96(%rsp)
	movq	96(%rbx), %r10
	movq	104(%rbx), %r11
	movq	%r10, 112(%rsp)
	movq	%r11, 120(%rsp)
	movq	112(%rbx), %r8
	movq	120(%rbx), %r9
	movq	%r8, 128(%rsp)
	movq	%r9, 136(%rsp)
	movq	128(%rbx), %rsi
	movq	136(%rbx), %rdi
	movq	%rsi, 144(%rsp)
	movq	%rdi, 152(%rsp)
	movl	144(%rbx), %eax
	movl	%eax, 160(%rsp)
	subq	$160, %rsp
	.cfi_def_cfa_offset 400
	movups	%xmm10, (%rsp)
	movups	%xmm8, 16(%rsp)
	movups	%xmm6, 32(%rsp)
	movups	%xmm4, 48(%rsp)
	movups	%xmm2, 64(%rsp)
	movups	%xmm0, 80(%rsp)
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movq	%rsi, 128(%rsp)
	movq	%rdi, 136(%rsp)
	movl	%eax, 144(%rsp)
	movq	%r14, %rdx
	movq	%r12, %rsi
	movq	%r13, %rdi
	call	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_SJ_T1_T2_
	subq	$148, %rbx
	addq	$160, %rsp
	.cfi_def_cfa_offset 240
	testq	%r12, %r12
	jne	.L54
	movq	%rbp, %rax
	subq	%r13, %rax
	leaq	-148(%rbp), %r12
	movabsq	$1495681951922396077, %r14
	cmpq	$148, %rax
	jle	.L50
.L58:
	movdqu	(%r12), %xmm2
	movaps	%xmm2, 16(%rsp)
	movdqu	16(%r12), %xmm0
	movaps	%xmm0, 32(%rsp)
	movq	32(%r12), %r10
	movq	40(%r12), %r11
	movq	%r10, 48(%rsp)
	movq	%r11, 56(%rsp)
	movq	48(%r12), %r8
	movq	56(%r12), %r9
	movq	%r8, 64(%rsp)
	movq	%r9, 72(%rsp)
	movq	64(%r12), %rsi
	movq	72(%r12), %rdi
	movq	%rsi, 80(%rsp)
	movq	%rdi, 88(%rsp)
	movq	80(%r12), %rax
	movq	88(%r12), %rdx
	movq	%rax, 96(%rsp)
	movq	%rdx, 104(%rsp)
	movdqu	96(%r12), %xmm4
	movaps	%xmm4, 112(%rsp)
	movdqu	112(%r12), %xmm6
	movaps	%xmm6, 128(%rsp)
	movdqu	128(%r12), %xmm8
	movaps	%xmm8, 144(%rsp)
	movl	144(%r12), %ebp
	movl	%ebp, 160(%rsp)
	movdqu	0(%r13), %xmm3
	movups	%xmm3, (%r12)
	movdqu	16(%r13), %xmm5
	movups	%xmm5, 16(%r12)
	movdqu	32(%r13), %xmm7
	movups	%xmm7, 32(%r12)
	movdqu	48(%r13), %xmm3
	movups	%xmm3, 48(%r12)
	movdqu	64(%r13), %xmm5
	movups	%xmm5, 64(%r12)
	movdqu	80(%r13), %xmm7
	movups	%xmm7, 80(%r12)
	movdqu	96(%r13), %xmm3
	movups	%xmm3, 96(%r12)
	movdqu	112(%r13), %xmm5
	movups	%xmm5, 112(%r12)
	movdqu	128(%r13), %xmm7
	movups	%xmm7, 128(%r12)
	movl	144(%r13), %ecx
	movl	%ecx, 144(%r12)
	movq	%r12, %rbx
	subq	%r13, %rbx
	movq	%rbx, %rcx
	sarq	$2, %rcx
	imulq	%r14, %rcx
	subq	$160, %rsp
	.cfi_def_cfa_offset 400
	movups	%xmm2, (%rsp)
	movups	%xmm0, 16(%rsp)
	movq	%r10, 32(%rsp)
	movq	%r11, 40(%rsp)
	movq	%r8, 48(%rsp)
	movq	%r9, 56(%rsp)
	movq	%rsi, 64(%rsp)
	movq	%rdi, 72(%rsp)
	movq	%rax, 80(%rsp)
	movq	%rdx, 88(%rsp)
	movups	%xmm4, 96(%rsp)
	movups	%xmm6, 112(%rsp)
	movups	%xmm8, 128(%rsp)
	movl	%ebp, 144(%rsp)
	movq	%rcx, %rdx
	movl	$0, %esi
	movq	%r13, %rdi
	call	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_SJ_T1_T2_
	subq	$148, %r12
	addq	$160, %rsp
	.cfi_def_cfa_offset 240
	cmpq	$148, %rbx
	jg	.L58
.L50:
	addq	$184, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L87:
	.cfi_restore_state
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movdqu	112(%r14), %xmm8
	movaps	%xmm8, 128(%rsp)
	movdqu	128(%r14), %xmm10
	movaps	%xmm10, 144(%rsp)
	movl	144(%r14), %edx
	movl	%edx, 160(%rsp)
	movdqu	(%rax), %xmm3
	movups	%xmm3, (%r14)
	movdqu	16(%rax), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	32(%rax), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	48(%rax), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	64(%rax), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	80(%rax), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	96(%rax), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	112(%rax), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	128(%rax), %xmm7
	movups	%xmm7, 128(%r14)
	movl	144(%rax), %ecx
	movl	%ecx, 144(%r14)
	movups	%xmm6, (%rax)
	movups	%xmm4, 16(%rax)
	movups	%xmm2, 32(%rax)
	movups	%xmm0, 48(%rax)
	movq	%r12, 64(%rax)
	movq	%r13, 72(%rax)
	movq	%r10, 80(%rax)
	movq	%r11, 88(%rax)
	movq	%r8, 96(%rax)
	movq	%r9, 104(%rax)
	movups	%xmm8, 112(%rax)
	movups	%xmm10, 128(%rax)
	movl	%edx, 144(%rax)
	jmp	.L61
.L62:
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movq	112(%r14), %rax
	movq	120(%r14), %rdx
	movq	%rax, 128(%rsp)
	movq	%rdx, 136(%rsp)
	movdqu	128(%r14), %xmm8
	movaps	%xmm8, 144(%rsp)
	movl	144(%r14), %ecx
	movl	%ecx, 160(%rsp)
	movdqu	148(%r14), %xmm3
	movups	%xmm3, (%r14)
	movdqu	164(%r14), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	180(%r14), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	196(%r14), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	212(%r14), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	228(%r14), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	244(%r14), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	260(%r14), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	276(%r14), %xmm7
	movups	%xmm7, 128(%r14)
	movl	292(%r14), %edi
	movl	%edi, 144(%r14)
	movups	%xmm6, 148(%r14)
	movups	%xmm4, 164(%r14)
	movups	%xmm2, 180(%r14)
	movups	%xmm0, 196(%r14)
	movq	%r12, 212(%r14)
	movq	%r13, 220(%r14)
	movq	%r10, 228(%r14)
	movq	%r11, 236(%r14)
	movq	%r8, 244(%r14)
	movq	%r9, 252(%r14)
	movq	%rax, 260(%r14)
	movq	%rdx, 268(%r14)
	movups	%xmm8, 276(%r14)
	movl	%ecx, 292(%r14)
	jmp	.L61
.L59:
	movl	-144(%rsi), %edi
	cmpl	%edi, %ecx
	jl	.L85
	cmpl	%edi, %edx
	jge	.L65
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movq	112(%r14), %rax
	movq	120(%r14), %rdx
	movq	%rax, 128(%rsp)
	movq	%rdx, 136(%rsp)
	movdqu	128(%r14), %xmm8
	movaps	%xmm8, 144(%rsp)
	movl	144(%r14), %ecx
	movl	%ecx, 160(%rsp)
	movdqu	-148(%rsi), %xmm3
	movups	%xmm3, (%r14)
	movdqu	-132(%rsi), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	-116(%rsi), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	-100(%rsi), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	-84(%rsi), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	-68(%rsi), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	-52(%rsi), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	-36(%rsi), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	-20(%rsi), %xmm7
	movups	%xmm7, 128(%r14)
	movl	-4(%rsi), %edi
	movl	%edi, 144(%r14)
	movups	%xmm6, -148(%rsi)
	movups	%xmm4, -132(%rsi)
	movups	%xmm2, -116(%rsi)
	movups	%xmm0, -100(%rsi)
	movq	%r12, -84(%rsi)
	movq	%r13, -76(%rsi)
	movq	%r10, -68(%rsi)
	movq	%r11, -60(%rsi)
	movq	%r8, -52(%rsi)
	movq	%r9, -44(%rsi)
	movq	%rax, -36(%rsi)
	movq	%rdx, -28(%rsi)
	movups	%xmm8, -20(%rsi)
	movl	%ecx, -4(%rsi)
	jmp	.L61
.L85:
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movq	112(%r14), %rax
	movq	120(%r14), %rdx
	movq	%rax, 128(%rsp)
	movq	%rdx, 136(%rsp)
	movdqu	128(%r14), %xmm8
	movaps	%xmm8, 144(%rsp)
	movl	144(%r14), %ecx
	movl	%ecx, 160(%rsp)
	movdqu	148(%r14), %xmm3
	movups	%xmm3, (%r14)
	movdqu	164(%r14), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	180(%r14), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	196(%r14), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	212(%r14), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	228(%r14), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	244(%r14), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	260(%r14), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	276(%r14), %xmm7
	movups	%xmm7, 128(%r14)
	movl	292(%r14), %edi
	movl	%edi, 144(%r14)
	movups	%xmm6, 148(%r14)
	movups	%xmm4, 164(%r14)
	movups	%xmm2, 180(%r14)
	movups	%xmm0, 196(%r14)
	movq	%r12, 212(%r14)
	movq	%r13, 220(%r14)
	movq	%r10, 228(%r14)
	movq	%r11, 236(%r14)
	movq	%r8, 244(%r14)
	movq	%r9, 252(%r14)
	movq	%rax, 260(%r14)
	movq	%rdx, 268(%r14)
	movups	%xmm8, 276(%r14)
	movl	%ecx, 292(%r14)
	jmp	.L61
.L65:
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movdqu	112(%r14), %xmm8
	movaps	%xmm8, 128(%rsp)
	movdqu	128(%r14), %xmm10
	movaps	%xmm10, 144(%rsp)
	movl	144(%r14), %edx
	movl	%edx, 160(%rsp)
	movdqu	(%rax), %xmm3
	movups	%xmm3, (%r14)
	movdqu	16(%rax), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	32(%rax), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	48(%rax), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	64(%rax), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	80(%rax), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	96(%rax), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	112(%rax), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	128(%rax), %xmm7
	movups	%xmm7, 128(%r14)
	movl	144(%rax), %ecx
	movl	%ecx, 144(%r14)
	movups	%xmm6, (%rax)
	movups	%xmm4, 16(%rax)
	movups	%xmm2, 32(%rax)
	movups	%xmm0, 48(%rax)
	movq	%r12, 64(%rax)
	movq	%r13, 72(%rax)
	movq	%r10, 80(%rax)
	movq	%r11, 88(%rax)
	movq	%r8, 96(%rax)
	movq	%r9, 104(%rax)
	movups	%xmm8, 112(%rax)
	movups	%xmm10, 128(%rax)
	movl	%edx, 144(%rax)
	jmp	.L61
.L68:
	subq	$148, %rax
	jmp	.L70
.L88:
	movq	(%rsp), %rsi
	movq	8(%rsp), %rbx
	movq	%rbx, %rdx
	movq	%rbp, %rdi
	call	_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_T1_
	movq	%rbp, %rax
	subq	%r14, %rax
	cmpq	$2368, %rax
	jle	.L50
	testq	%rbx, %rbx
	je	.L86
	movq	%rbp, %rsi
.L53:
	subq	$1, %rbx
	sarq	$2, %rax
	movabsq	$1495681951922396077, %rdi
	imulq	%rdi, %rax
	movq	%rax, %rdx
	shrq	$63, %rax
	addq	%rdx, %rax
	sarq	%rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,4), %rax
	leaq	(%r14,%rax,4), %rax
	leaq	148(%r14), %rbp
	movl	152(%r14), %ecx
	movl	4(%rax), %edx
	cmpl	%edx, %ecx
	jge	.L59
	movl	-144(%rsi), %edi
	cmpl	%edi, %edx
	jl	.L87
	cmpl	%edi, %ecx
	jge	.L62
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movq	112(%r14), %rax
	movq	120(%r14), %rdx
	movq	%rax, 128(%rsp)
	movq	%rdx, 136(%rsp)
	movdqu	128(%r14), %xmm8
	movaps	%xmm8, 144(%rsp)
	movl	144(%r14), %ecx
	movl	%ecx, 160(%rsp)
	movdqu	-148(%rsi), %xmm3
	movups	%xmm3, (%r14)
	movdqu	-132(%rsi), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	-116(%rsi), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	-100(%rsi), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	-84(%rsi), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	-68(%rsi), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	-52(%rsi), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	-36(%rsi), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	-20(%rsi), %xmm7
	movups	%xmm7, 128(%r14)
	movl	-4(%rsi), %edi
	movl	%edi, 144(%r14)
	movups	%xmm6, -148(%rsi)
	movups	%xmm4, -132(%rsi)
	movups	%xmm2, -116(%rsi)
	movups	%xmm0, -100(%rsi)
	movq	%r12, -84(%rsi)
	movq	%r13, -76(%rsi)
	movq	%r10, -68(%rsi)
	movq	%r11, -60(%rsi)
	movq	%r8, -52(%rsi)
	movq	%r9, -44(%rsi)
	movq	%rax, -36(%rsi)
	movq	%rdx, -28(%rsi)
	movups	%xmm8, -20(%rsi)
	movl	%ecx, -4(%rsi)
.L61:
	movq	%rsi, %rax
	movq	%rsi, (%rsp)
	movq	%rbx, 8(%rsp)
.L63:
	movl	4(%r14), %ecx
	cmpl	4(%rbp), %ecx
	jle	.L66
	leaq	148(%rbp), %rdx
.L67:
	movq	%rdx, %rbp
	addq	$148, %rdx
	cmpl	-144(%rdx), %ecx
	jg	.L67
.L66:
	cmpl	-144(%rax), %ecx
	jge	.L68
	leaq	-296(%rax), %rdx
.L69:
	movq	%rdx, %rax
	subq	$148, %rdx
	cmpl	152(%rdx), %ecx
	jl	.L69
.L70:
	cmpq	%rax, %rbp
	jnb	.L88
	movdqu	0(%rbp), %xmm2
	movaps	%xmm2, 16(%rsp)
	movdqu	16(%rbp), %xmm0
	movaps	%xmm0, 32(%rsp)
	movq	32(%rbp), %r12
	movq	40(%rbp), %r13
	movq	%r12, 48(%rsp)
	movq	%r13, 56(%rsp)
	movq	48(%rbp), %r10
	movq	56(%rbp), %r11
	movq	%r10, 64(%rsp)
	movq	%r11, 72(%rsp)
	movq	64(%rbp), %r8
	movq	72(%rbp), %r9
	movq	%r8, 80(%rsp)
	movq	%r9, 88(%rsp)
	movdqu	80(%rbp), %xmm4
	movaps	%xmm4, 96(%rsp)
	movdqu	96(%rbp), %xmm6
	movaps	%xmm6, 112(%rsp)
	movq	112(%rbp), %rsi
	movq	120(%rbp), %rdi
	movq	%rsi, 128(%rsp)
	movq	%rdi, 136(%rsp)
	movq	128(%rbp), %rcx
	movq	136(%rbp), %rbx
	movq	%rcx, 144(%rsp)
	movq	%rbx, 152(%rsp)
	movl	144(%rbp), %edx
	movl	%edx, 160(%rsp)
	movdqu	(%rax), %xmm1
	movups	%xmm1, 0(%rbp)
	movdqu	16(%rax), %xmm3
	movups	%xmm3, 16(%rbp)
	movdqu	32(%rax), %xmm5
	movups	%xmm5, 32(%rbp)
	movdqu	48(%rax), %xmm7
	movups	%xmm7, 48(%rbp)
	movdqu	64(%rax), %xmm1
	movups	%xmm1, 64(%rbp)
	movdqu	80(%rax), %xmm3
	movups	%xmm3, 80(%rbp)
	movdqu	96(%rax), %xmm5
	movups	%xmm5, 96(%rbp)
	movdqu	112(%rax), %xmm7
	movups	%xmm7, 112(%rbp)
	movdqu	128(%rax), %xmm1
	movups	%xmm1, 128(%rbp)
	movl	144(%rax), %r15d
	movl	%r15d, 144(%rbp)
	movups	%xmm2, (%rax)
	movups	%xmm0, 16(%rax)
	movq	%r12, 32(%rax)
	movq	%r13, 40(%rax)
	movq	%r10, 48(%rax)
	movq	%r11, 56(%rax)
	movq	%r8, 64(%rax)
	movq	%r9, 72(%rax)
	movups	%xmm4, 80(%rax)
	movups	%xmm6, 96(%rax)
	movq	%rsi, 112(%rax)
	movq	%rdi, 120(%rax)
	movq	%rcx, 128(%rax)
	movq	%rbx, 136(%rax)
	movl	%edx, 144(%rax)
	addq	$148, %rbp
	jmp	.L63
.L73:
	sarq	$2, %rax
	movabsq	$1495681951922396077, %rdx
	imulq	%rdx, %rax
	movq	%rax, %r14
	movq	%rsi, %rbp
	jmp	.L74
	.cfi_endproc
.LFE4619:
	.size	_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_T1_, .-_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_T1_
	.type	_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_T1_, @function
_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_T1_:
.LFB4723:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$184, %rsp
	.cfi_def_cfa_offset 240
	movq	%rsi, %r12
	subq	%rdi, %rsi
	cmpq	$2368, %rsi
	jle	.L89
	movq	%rdi, %r13
	testq	%rdx, %rdx
	je	.L121
	movq	%rsi, %rax
	movq	%r12, %rsi
	movq	%rdx, %rbx
	movq	%rdi, %r14
	jmp	.L92
.L136:
	movq	%rax, %rsi
	movq	%r14, %r13
	sarq	$2, %rsi
	movabsq	$1495681951922396077, %rax
	imulq	%rax, %rsi
	movq	%rsi, %r14
.L122:
	leaq	-2(%r14), %rdx
	movq	%rdx, %rax
	shrq	$63, %rax
	addq	%rdx, %rax
	sarq	%rax
	movq	%rax, %r12
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,4), %rax
	leaq	0(%r13,%rax,4), %rbx
	jmp	.L96
.L93:
	subq	$1, %r12
.L96:
	movdqu	(%rbx), %xmm10
	movaps	%xmm10, 16(%rsp)
	movdqu	16(%rbx), %xmm8
	movaps	%xmm8, 32(%rsp)
	movdqu	32(%rbx), %xmm6
	movaps	%xmm6, 48(%rsp)
	movdqu	48(%rbx), %xmm4
	movaps	%xmm4, 64(%rsp)
	movdqu	64(%rbx), %xmm2
	movaps	%xmm2, 80(%rsp)
	movdqu	80(%rbx), %xmm0
	movaps	%xmm0, 96(%rsp)
	movq	96(%rbx), %r10
	movq	104(%rbx), %r11
	movq	%r10, 112(%rsp)
	movq	%r11, 120(%rsp)
	movq	112(%rbx), %r8
	movq	120(%rbx), %r9
	movq	%r8, 128(%rsp)
	movq	%r9, 136(%rsp)
	movq	128(%rbx), %rsi
	movq	136(%rbx), %rdi
	movq	%rsi, 144(%rsp)
	movq	%rdi, 152(%rsp)
	movl	144(%rbx), %eax
	movl	%eax, 160(%rsp)
	subq	$160, %rsp
	.cfi_def_cfa_offset 400
	movups	%xmm10, (%rsp)
	movups	%xmm8, 16(%rsp)
	movups	%xmm6, 32(%rsp)
	movups	%xmm4, 48(%rsp)
	movups	%xmm2, 64(%rsp)
	movups	%xmm0, 80(%rsp)
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movq	%rsi, 128(%rsp)
	movq	%rdi, 136(%rsp)
	movl	%eax, 144(%rsp)
	movq	%r14, %rdx
	movq	%r12, %rsi
	movq	%r13, %rdi
	call	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_
	subq	$148, %rbx
	addq	$160, %rsp
	.cfi_def_cfa_offset 240
	testq	%r12, %r12
	jne	.L93
	movq	%rbp, %rax
	subq	%r13, %rax
	leaq	-148(%rbp), %r12
	movabsq	$1495681951922396077, %r14
	cmpq	$148, %rax
	jle	.L89
.L97:
	movdqu	(%r12), %xmm2
	movaps	%xmm2, 16(%rsp)
	movdqu	16(%r12), %xmm0
	movaps	%xmm0, 32(%rsp)
	movq	32(%r12), %r10
	movq	40(%r12), %r11
	movq	%r10, 48(%rsp)
	movq	%r11, 56(%rsp)
	movq	48(%r12), %r8
	movq	56(%r12), %r9
	movq	%r8, 64(%rsp)
	movq	%r9, 72(%rsp)
	movq	64(%r12), %rsi
	movq	72(%r12), %rdi
	movq	%rsi, 80(%rsp)
	movq	%rdi, 88(%rsp)
	movdqu	80(%r12), %xmm4
	movaps	%xmm4, 96(%rsp)
	movdqu	96(%r12), %xmm6
	movaps	%xmm6, 112(%rsp)
	movdqu	112(%r12), %xmm8
	movaps	%xmm8, 128(%rsp)
	movq	128(%r12), %rax
	movq	136(%r12), %rdx
	movq	%rax, 144(%rsp)
	movq	%rdx, 152(%rsp)
	movl	144(%r12), %ebp
	movl	%ebp, 160(%rsp)
	movdqu	0(%r13), %xmm3
	movups	%xmm3, (%r12)
	movdqu	16(%r13), %xmm5
	movups	%xmm5, 16(%r12)
	movdqu	32(%r13), %xmm7
	movups	%xmm7, 32(%r12)
	movdqu	48(%r13), %xmm3
	movups	%xmm3, 48(%r12)
	movdqu	64(%r13), %xmm5
	movups	%xmm5, 64(%r12)
	movdqu	80(%r13), %xmm7
	movups	%xmm7, 80(%r12)
	movdqu	96(%r13), %xmm3
	movups	%xmm3, 96(%r12)
	movdqu	112(%r13), %xmm5
	movups	%xmm5, 112(%r12)
	movdqu	128(%r13), %xmm7
	movups	%xmm7, 128(%r12)
	movl	144(%r13), %ecx
	movl	%ecx, 144(%r12)
	movq	%r12, %rbx
	subq	%r13, %rbx
	movq	%rbx, %rcx
	sarq	$2, %rcx
	imulq	%r14, %rcx
	subq	$160, %rsp
	.cfi_def_cfa_offset 400
	movups	%xmm2, (%rsp)
	movups	%xmm0, 16(%rsp)
	movq	%r10, 32(%rsp)
	movq	%r11, 40(%rsp)
	movq	%r8, 48(%rsp)
	movq	%r9, 56(%rsp)
	movq	%rsi, 64(%rsp)
	movq	%rdi, 72(%rsp)
	movups	%xmm4, 80(%rsp)
	movups	%xmm6, 96(%rsp)
	movups	%xmm8, 112(%rsp)
	movq	%rax, 128(%rsp)
	movq	%rdx, 136(%rsp)
	movl	%ebp, 144(%rsp)
	movq	%rcx, %rdx
	movl	$0, %esi
	movq	%r13, %rdi
	call	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_
	subq	$148, %r12
	addq	$160, %rsp
	.cfi_def_cfa_offset 240
	cmpq	$148, %rbx
	jg	.L97
.L89:
	addq	$184, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L137:
	.cfi_restore_state
	movl	4(%rax), %r9d
	cmpl	%r9d, 152(%r14)
	jge	.L99
.L98:
	movl	-148(%rsi), %r8d
	cmpl	%r8d, %ecx
	jl	.L102
	je	.L131
.L103:
	cmpl	%r8d, %edi
	jl	.L104
	je	.L132
.L107:
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movdqu	112(%r14), %xmm8
	movaps	%xmm8, 128(%rsp)
	movdqu	128(%r14), %xmm10
	movaps	%xmm10, 144(%rsp)
	movl	144(%r14), %eax
	movl	%eax, 160(%rsp)
	movdqu	148(%r14), %xmm3
	movups	%xmm3, (%r14)
	movdqu	164(%r14), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	180(%r14), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	196(%r14), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	212(%r14), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	228(%r14), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	244(%r14), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	260(%r14), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	276(%r14), %xmm7
	movups	%xmm7, 128(%r14)
	movl	292(%r14), %ecx
	movl	%ecx, 144(%r14)
	movups	%xmm6, 148(%r14)
	movups	%xmm4, 164(%r14)
	movups	%xmm2, 180(%r14)
	movups	%xmm0, 196(%r14)
	movq	%r12, 212(%r14)
	movq	%r13, 220(%r14)
	movq	%r10, 228(%r14)
	movq	%r11, 236(%r14)
	movq	%r8, 244(%r14)
	movq	%r9, 252(%r14)
	movups	%xmm8, 260(%r14)
	movups	%xmm10, 276(%r14)
	movl	%eax, 292(%r14)
	jmp	.L106
.L131:
	movl	-144(%rsi), %ecx
	cmpl	%ecx, 4(%rax)
	jge	.L103
.L102:
	movdqu	(%r14), %xmm4
	movaps	%xmm4, 16(%rsp)
	movdqu	16(%r14), %xmm2
	movaps	%xmm2, 32(%rsp)
	movdqu	32(%r14), %xmm0
	movaps	%xmm0, 48(%rsp)
	movdqu	48(%r14), %xmm6
	movaps	%xmm6, 64(%rsp)
	movdqu	64(%r14), %xmm8
	movaps	%xmm8, 80(%rsp)
	movdqu	80(%r14), %xmm10
	movaps	%xmm10, 96(%rsp)
	movq	96(%r14), %r12
	movq	104(%r14), %r13
	movq	%r12, 112(%rsp)
	movq	%r13, 120(%rsp)
	movq	112(%r14), %r10
	movq	120(%r14), %r11
	movq	%r10, 128(%rsp)
	movq	%r11, 136(%rsp)
	movq	128(%r14), %r8
	movq	136(%r14), %r9
	movq	%r8, 144(%rsp)
	movq	%r9, 152(%rsp)
	movl	144(%r14), %ecx
	movl	%ecx, 160(%rsp)
	movdqu	(%rax), %xmm3
	movups	%xmm3, (%r14)
	movdqu	16(%rax), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	32(%rax), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	48(%rax), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	64(%rax), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	80(%rax), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	96(%rax), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	112(%rax), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	128(%rax), %xmm7
	movups	%xmm7, 128(%r14)
	movl	144(%rax), %edi
	movl	%edi, 144(%r14)
	movups	%xmm4, (%rax)
	movups	%xmm2, 16(%rax)
	movups	%xmm0, 32(%rax)
	movups	%xmm6, 48(%rax)
	movups	%xmm8, 64(%rax)
	movups	%xmm10, 80(%rax)
	movq	%r12, 96(%rax)
	movq	%r13, 104(%rax)
	movq	%r10, 112(%rax)
	movq	%r11, 120(%rax)
	movq	%r8, 128(%rax)
	movq	%r9, 136(%rax)
	movl	%ecx, 144(%rax)
.L106:
	movq	%rsi, %rax
	movq	%rsi, (%rsp)
	movq	%rbx, 8(%rsp)
	jmp	.L108
.L132:
	movl	-144(%rsi), %eax
	cmpl	%eax, 152(%r14)
	jge	.L107
.L104:
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movdqu	112(%r14), %xmm8
	movaps	%xmm8, 128(%rsp)
	movdqu	128(%r14), %xmm10
	movaps	%xmm10, 144(%rsp)
	movl	144(%r14), %eax
	movl	%eax, 160(%rsp)
	movdqu	-148(%rsi), %xmm3
	movups	%xmm3, (%r14)
	movdqu	-132(%rsi), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	-116(%rsi), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	-100(%rsi), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	-84(%rsi), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	-68(%rsi), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	-52(%rsi), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	-36(%rsi), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	-20(%rsi), %xmm7
	movups	%xmm7, 128(%r14)
	movl	-4(%rsi), %ecx
	movl	%ecx, 144(%r14)
	movups	%xmm6, -148(%rsi)
	movups	%xmm4, -132(%rsi)
	movups	%xmm2, -116(%rsi)
	movups	%xmm0, -100(%rsi)
	movq	%r12, -84(%rsi)
	movq	%r13, -76(%rsi)
	movq	%r10, -68(%rsi)
	movq	%r11, -60(%rsi)
	movq	%r8, -52(%rsi)
	movq	%r9, -44(%rsi)
	movups	%xmm8, -36(%rsi)
	movups	%xmm10, -20(%rsi)
	movl	%eax, -4(%rsi)
	jmp	.L106
.L138:
	movl	-144(%rsi), %edi
	cmpl	%edi, 152(%r14)
	jge	.L109
.L100:
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movdqu	112(%r14), %xmm8
	movaps	%xmm8, 128(%rsp)
	movdqu	128(%r14), %xmm10
	movaps	%xmm10, 144(%rsp)
	movl	144(%r14), %eax
	movl	%eax, 160(%rsp)
	movdqu	148(%r14), %xmm3
	movups	%xmm3, (%r14)
	movdqu	164(%r14), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	180(%r14), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	196(%r14), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	212(%r14), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	228(%r14), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	244(%r14), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	260(%r14), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	276(%r14), %xmm7
	movups	%xmm7, 128(%r14)
	movl	292(%r14), %ecx
	movl	%ecx, 144(%r14)
	movups	%xmm6, 148(%r14)
	movups	%xmm4, 164(%r14)
	movups	%xmm2, 180(%r14)
	movups	%xmm0, 196(%r14)
	movq	%r12, 212(%r14)
	movq	%r13, 220(%r14)
	movq	%r10, 228(%r14)
	movq	%r11, 236(%r14)
	movq	%r8, 244(%r14)
	movq	%r9, 252(%r14)
	movups	%xmm8, 260(%r14)
	movups	%xmm10, 276(%r14)
	movl	%eax, 292(%r14)
	jmp	.L106
.L139:
	movl	-144(%rsi), %edi
	cmpl	%edi, 4(%rax)
	jge	.L112
.L110:
	movdqu	(%r14), %xmm6
	movaps	%xmm6, 16(%rsp)
	movdqu	16(%r14), %xmm4
	movaps	%xmm4, 32(%rsp)
	movdqu	32(%r14), %xmm2
	movaps	%xmm2, 48(%rsp)
	movdqu	48(%r14), %xmm0
	movaps	%xmm0, 64(%rsp)
	movq	64(%r14), %r12
	movq	72(%r14), %r13
	movq	%r12, 80(%rsp)
	movq	%r13, 88(%rsp)
	movq	80(%r14), %r10
	movq	88(%r14), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%r14), %r8
	movq	104(%r14), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movdqu	112(%r14), %xmm8
	movaps	%xmm8, 128(%rsp)
	movdqu	128(%r14), %xmm10
	movaps	%xmm10, 144(%rsp)
	movl	144(%r14), %eax
	movl	%eax, 160(%rsp)
	movdqu	-148(%rsi), %xmm3
	movups	%xmm3, (%r14)
	movdqu	-132(%rsi), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	-116(%rsi), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	-100(%rsi), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	-84(%rsi), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	-68(%rsi), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	-52(%rsi), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	-36(%rsi), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	-20(%rsi), %xmm7
	movups	%xmm7, 128(%r14)
	movl	-4(%rsi), %ecx
	movl	%ecx, 144(%r14)
	movups	%xmm6, -148(%rsi)
	movups	%xmm4, -132(%rsi)
	movups	%xmm2, -116(%rsi)
	movups	%xmm0, -100(%rsi)
	movq	%r12, -84(%rsi)
	movq	%r13, -76(%rsi)
	movq	%r10, -68(%rsi)
	movq	%r11, -60(%rsi)
	movq	%r8, -52(%rsi)
	movq	%r9, -44(%rsi)
	movups	%xmm8, -36(%rsi)
	movups	%xmm10, -20(%rsi)
	movl	%eax, -4(%rsi)
	jmp	.L106
.L133:
	movl	4(%r14), %edi
	cmpl	%edi, 4(%rdx)
	jge	.L115
.L114:
	addq	$148, %rdx
.L113:
	movq	%rdx, %rbp
	movl	(%rdx), %esi
	cmpl	%ecx, %esi
	jl	.L114
	je	.L133
.L115:
	leaq	-148(%rax), %rdx
	jmp	.L116
.L134:
	movl	4(%rdx), %ebx
	cmpl	%ebx, 4(%r14)
	jge	.L118
.L117:
	subq	$148, %rdx
.L116:
	movq	%rdx, %rax
	movl	(%rdx), %esi
	cmpl	%esi, %ecx
	jl	.L117
	je	.L134
.L118:
	cmpq	%rax, %rbp
	jnb	.L135
	movdqu	0(%rbp), %xmm2
	movaps	%xmm2, 16(%rsp)
	movdqu	16(%rbp), %xmm0
	movaps	%xmm0, 32(%rsp)
	movq	32(%rbp), %r12
	movq	40(%rbp), %r13
	movq	%r12, 48(%rsp)
	movq	%r13, 56(%rsp)
	movdqu	48(%rbp), %xmm4
	movaps	%xmm4, 64(%rsp)
	movdqu	64(%rbp), %xmm6
	movaps	%xmm6, 80(%rsp)
	movq	80(%rbp), %r10
	movq	88(%rbp), %r11
	movq	%r10, 96(%rsp)
	movq	%r11, 104(%rsp)
	movq	96(%rbp), %r8
	movq	104(%rbp), %r9
	movq	%r8, 112(%rsp)
	movq	%r9, 120(%rsp)
	movq	112(%rbp), %rsi
	movq	120(%rbp), %rdi
	movq	%rsi, 128(%rsp)
	movq	%rdi, 136(%rsp)
	movq	128(%rbp), %rcx
	movq	136(%rbp), %rbx
	movq	%rcx, 144(%rsp)
	movq	%rbx, 152(%rsp)
	movl	144(%rbp), %edx
	movl	%edx, 160(%rsp)
	movdqu	(%rax), %xmm1
	movups	%xmm1, 0(%rbp)
	movdqu	16(%rax), %xmm3
	movups	%xmm3, 16(%rbp)
	movdqu	32(%rax), %xmm5
	movups	%xmm5, 32(%rbp)
	movdqu	48(%rax), %xmm7
	movups	%xmm7, 48(%rbp)
	movdqu	64(%rax), %xmm1
	movups	%xmm1, 64(%rbp)
	movdqu	80(%rax), %xmm3
	movups	%xmm3, 80(%rbp)
	movdqu	96(%rax), %xmm5
	movups	%xmm5, 96(%rbp)
	movdqu	112(%rax), %xmm7
	movups	%xmm7, 112(%rbp)
	movdqu	128(%rax), %xmm1
	movups	%xmm1, 128(%rbp)
	movl	144(%rax), %r15d
	movl	%r15d, 144(%rbp)
	movups	%xmm2, (%rax)
	movups	%xmm0, 16(%rax)
	movq	%r12, 32(%rax)
	movq	%r13, 40(%rax)
	movups	%xmm4, 48(%rax)
	movups	%xmm6, 64(%rax)
	movq	%r10, 80(%rax)
	movq	%r11, 88(%rax)
	movq	%r8, 96(%rax)
	movq	%r9, 104(%rax)
	movq	%rsi, 112(%rax)
	movq	%rdi, 120(%rax)
	movq	%rcx, 128(%rax)
	movq	%rbx, 136(%rax)
	movl	%edx, 144(%rax)
	leaq	148(%rbp), %rdx
.L108:
	movl	(%r14), %ecx
	jmp	.L113
.L135:
	movq	(%rsp), %rsi
	movq	8(%rsp), %rbx
	movq	%rbx, %rdx
	movq	%rbp, %rdi
	call	_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_T1_
	movq	%rbp, %rax
	subq	%r14, %rax
	cmpq	$2368, %rax
	jle	.L89
	testq	%rbx, %rbx
	je	.L136
	movq	%rbp, %rsi
.L92:
	subq	$1, %rbx
	sarq	$2, %rax
	movabsq	$1495681951922396077, %rdi
	imulq	%rdi, %rax
	movq	%rax, %rdx
	shrq	$63, %rax
	addq	%rdx, %rax
	sarq	%rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,4), %rax
	leaq	(%r14,%rax,4), %rax
	leaq	148(%r14), %rdx
	movl	148(%r14), %edi
	movl	(%rax), %ecx
	cmpl	%ecx, %edi
	jl	.L98
	je	.L137
.L99:
	movl	-148(%rsi), %r8d
	cmpl	%r8d, %edi
	jl	.L100
	je	.L138
.L109:
	cmpl	%r8d, %ecx
	jl	.L110
	je	.L139
.L112:
	movdqu	(%r14), %xmm4
	movaps	%xmm4, 16(%rsp)
	movdqu	16(%r14), %xmm2
	movaps	%xmm2, 32(%rsp)
	movdqu	32(%r14), %xmm0
	movaps	%xmm0, 48(%rsp)
	movq	48(%r14), %r12
	movq	56(%r14), %r13
	movq	%r12, 64(%rsp)
	movq	%r13, 72(%rsp)
	movq	64(%r14), %r10
	movq	72(%r14), %r11
	movq	%r10, 80(%rsp)
	movq	%r11, 88(%rsp)
	movq	80(%r14), %r8
	movq	88(%r14), %r9
	movq	%r8, 96(%rsp)
	movq	%r9, 104(%rsp)
	movdqu	96(%r14), %xmm6
	movaps	%xmm6, 112(%rsp)
	movdqu	112(%r14), %xmm8
	movaps	%xmm8, 128(%rsp)
	movdqu	128(%r14), %xmm10
	movaps	%xmm10, 144(%rsp)
	movl	144(%r14), %ecx
	movl	%ecx, 160(%rsp)
	movdqu	(%rax), %xmm3
	movups	%xmm3, (%r14)
	movdqu	16(%rax), %xmm5
	movups	%xmm5, 16(%r14)
	movdqu	32(%rax), %xmm7
	movups	%xmm7, 32(%r14)
	movdqu	48(%rax), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	64(%rax), %xmm5
	movups	%xmm5, 64(%r14)
	movdqu	80(%rax), %xmm7
	movups	%xmm7, 80(%r14)
	movdqu	96(%rax), %xmm3
	movups	%xmm3, 96(%r14)
	movdqu	112(%rax), %xmm5
	movups	%xmm5, 112(%r14)
	movdqu	128(%rax), %xmm7
	movups	%xmm7, 128(%r14)
	movl	144(%rax), %edi
	movl	%edi, 144(%r14)
	movups	%xmm4, (%rax)
	movups	%xmm2, 16(%rax)
	movups	%xmm0, 32(%rax)
	movq	%r12, 48(%rax)
	movq	%r13, 56(%rax)
	movq	%r10, 64(%rax)
	movq	%r11, 72(%rax)
	movq	%r8, 80(%rax)
	movq	%r9, 88(%rax)
	movups	%xmm6, 96(%rax)
	movups	%xmm8, 112(%rax)
	movups	%xmm10, 128(%rax)
	movl	%ecx, 144(%rax)
	jmp	.L106
.L121:
	sarq	$2, %rsi
	movabsq	$1495681951922396077, %rax
	imulq	%rax, %rsi
	movq	%rsi, %r14
	movq	%r12, %rbp
	jmp	.L122
	.cfi_endproc
.LFE4723:
	.size	_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_T1_, .-_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_T1_
	.type	_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_, @function
_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_:
.LFB4863:
	.cfi_startproc
	cmpq	%rdi, %rsi
	je	.L150
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$168, %rsp
	.cfi_def_cfa_offset 208
	movq	%rdi, %rbx
	movq	%rsi, %r12
	leaq	148(%rdi), %rbp
	cmpq	%rsi, %rbp
	je	.L140
	movl	$148, %r13d
	jmp	.L147
.L153:
	movl	4(%rbx), %eax
	cmpl	%eax, 4(%rbp)
	jge	.L143
.L142:
	movdqu	(%rdi), %xmm0
	movaps	%xmm0, (%rsp)
	movdqu	16(%rdi), %xmm1
	movaps	%xmm1, 16(%rsp)
	movdqu	32(%rdi), %xmm2
	movaps	%xmm2, 32(%rsp)
	movdqu	48(%rdi), %xmm3
	movaps	%xmm3, 48(%rsp)
	movdqu	64(%rdi), %xmm4
	movaps	%xmm4, 64(%rsp)
	movdqu	80(%rdi), %xmm5
	movaps	%xmm5, 80(%rsp)
	movdqu	96(%rdi), %xmm6
	movaps	%xmm6, 96(%rsp)
	movdqu	112(%rdi), %xmm7
	movaps	%xmm7, 112(%rsp)
	movdqu	128(%rdi), %xmm0
	movaps	%xmm0, 128(%rsp)
	movl	144(%rdi), %eax
	movl	%eax, 144(%rsp)
	movq	%rdi, %rdx
	subq	%rbx, %rdx
	cmpq	$148, %rdx
	jle	.L145
	movq	%r13, %rax
	subq	%rdx, %rax
	addq	%rax, %rdi
	movq	%rbx, %rsi
	call	memmove@PLT
.L146:
	movdqa	(%rsp), %xmm1
	movups	%xmm1, (%rbx)
	movdqa	16(%rsp), %xmm2
	movups	%xmm2, 16(%rbx)
	movdqa	32(%rsp), %xmm3
	movups	%xmm3, 32(%rbx)
	movdqa	48(%rsp), %xmm4
	movups	%xmm4, 48(%rbx)
	movdqa	64(%rsp), %xmm5
	movups	%xmm5, 64(%rbx)
	movdqa	80(%rsp), %xmm6
	movups	%xmm6, 80(%rbx)
	movdqa	96(%rsp), %xmm7
	movups	%xmm7, 96(%rbx)
	movdqa	112(%rsp), %xmm0
	movups	%xmm0, 112(%rbx)
	movdqa	128(%rsp), %xmm1
	movups	%xmm1, 128(%rbx)
	movl	144(%rsp), %eax
	movl	%eax, 144(%rbx)
.L144:
	addq	$148, %rbp
	cmpq	%rbp, %r12
	je	.L140
.L147:
	movq	%rbp, %rdi
	movl	0(%rbp), %edx
	movl	(%rbx), %eax
	cmpl	%eax, %edx
	jl	.L142
	je	.L153
.L143:
	call	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_
	jmp	.L144
.L145:
	jne	.L146
	movdqu	(%rbx), %xmm2
	movups	%xmm2, (%rdi)
	movdqu	16(%rbx), %xmm3
	movups	%xmm3, 16(%rdi)
	movdqu	32(%rbx), %xmm4
	movups	%xmm4, 32(%rdi)
	movdqu	48(%rbx), %xmm5
	movups	%xmm5, 48(%rdi)
	movdqu	64(%rbx), %xmm6
	movups	%xmm6, 64(%rdi)
	movdqu	80(%rbx), %xmm7
	movups	%xmm7, 80(%rdi)
	movdqu	96(%rbx), %xmm2
	movups	%xmm2, 96(%rdi)
	movdqu	112(%rbx), %xmm3
	movups	%xmm3, 112(%rdi)
	movdqu	128(%rbx), %xmm4
	movups	%xmm4, 128(%rdi)
	movl	144(%rbx), %eax
	movl	%eax, 144(%rdi)
	jmp	.L146
.L140:
	addq	$168, %rsp
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L150:
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	ret
	.cfi_endproc
.LFE4863:
	.size	_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_, .-_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_
	.type	_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_, @function
_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_:
.LFB4789:
	.cfi_startproc
	cmpq	%rdi, %rsi
	je	.L163
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$168, %rsp
	.cfi_def_cfa_offset 208
	movq	%rdi, %rbp
	movq	%rsi, %r12
	leaq	148(%rdi), %rbx
	cmpq	%rbx, %rsi
	je	.L154
	movl	$148, %r13d
	jmp	.L160
.L157:
	je	.L166
.L158:
	movdqa	(%rsp), %xmm1
	movups	%xmm1, 0(%rbp)
	movdqa	16(%rsp), %xmm2
	movups	%xmm2, 16(%rbp)
	movdqa	32(%rsp), %xmm3
	movups	%xmm3, 32(%rbp)
	movdqa	48(%rsp), %xmm4
	movups	%xmm4, 48(%rbp)
	movdqa	64(%rsp), %xmm5
	movups	%xmm5, 64(%rbp)
	movdqa	80(%rsp), %xmm6
	movups	%xmm6, 80(%rbp)
	movdqa	96(%rsp), %xmm7
	movups	%xmm7, 96(%rbp)
	movdqa	112(%rsp), %xmm0
	movups	%xmm0, 112(%rbp)
	movdqa	128(%rsp), %xmm1
	movups	%xmm1, 128(%rbp)
	movl	144(%rsp), %eax
	movl	%eax, 144(%rbp)
.L159:
	addq	$148, %rbx
	cmpq	%rbx, %r12
	je	.L154
.L160:
	movq	%rbx, %rdi
	movl	4(%rbp), %eax
	cmpl	%eax, 4(%rbx)
	jge	.L156
	movdqu	(%rbx), %xmm0
	movaps	%xmm0, (%rsp)
	movdqu	16(%rbx), %xmm1
	movaps	%xmm1, 16(%rsp)
	movdqu	32(%rbx), %xmm2
	movaps	%xmm2, 32(%rsp)
	movdqu	48(%rbx), %xmm3
	movaps	%xmm3, 48(%rsp)
	movdqu	64(%rbx), %xmm4
	movaps	%xmm4, 64(%rsp)
	movdqu	80(%rbx), %xmm5
	movaps	%xmm5, 80(%rsp)
	movdqu	96(%rbx), %xmm6
	movaps	%xmm6, 96(%rsp)
	movdqu	112(%rbx), %xmm7
	movaps	%xmm7, 112(%rsp)
	movdqu	128(%rbx), %xmm0
	movaps	%xmm0, 128(%rsp)
	movl	144(%rbx), %eax
	movl	%eax, 144(%rsp)
	movq	%rbx, %rdx
	subq	%rbp, %rdx
	cmpq	$148, %rdx
	jle	.L157
	movq	%r13, %rax
	subq	%rdx, %rax
	addq	%rax, %rdi
	movq	%rbp, %rsi
	call	memmove@PLT
	jmp	.L158
.L166:
	movdqu	0(%rbp), %xmm2
	movups	%xmm2, (%rbx)
	movdqu	16(%rbp), %xmm3
	movups	%xmm3, 16(%rbx)
	movdqu	32(%rbp), %xmm4
	movups	%xmm4, 32(%rbx)
	movdqu	48(%rbp), %xmm5
	movups	%xmm5, 48(%rbx)
	movdqu	64(%rbp), %xmm6
	movups	%xmm6, 64(%rbx)
	movdqu	80(%rbp), %xmm7
	movups	%xmm7, 80(%rbx)
	movdqu	96(%rbp), %xmm2
	movups	%xmm2, 96(%rbx)
	movdqu	112(%rbp), %xmm3
	movups	%xmm3, 112(%rbx)
	movdqu	128(%rbp), %xmm4
	movups	%xmm4, 128(%rbx)
	movl	144(%rbp), %eax
	movl	%eax, 144(%rbx)
	jmp	.L158
.L156:
	call	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_
	jmp	.L159
.L154:
	addq	$168, %rsp
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L163:
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	ret
	.cfi_endproc
.LFE4789:
	.size	_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_, .-_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_
	.section	.text._ZNSt8__detail18__to_chars_10_implIjEEvPcjT_,"axG",@progbits,_ZNSt8__detail18__to_chars_10_implIjEEvPcjT_,comdat
	.weak	_ZNSt8__detail18__to_chars_10_implIjEEvPcjT_
	.type	_ZNSt8__detail18__to_chars_10_implIjEEvPcjT_, @function
_ZNSt8__detail18__to_chars_10_implIjEEvPcjT_:
.LFB3926:
	.cfi_startproc
	movl	%edx, %ecx
	subl	$1, %esi
	cmpl	$99, %edx
	jbe	.L168
	movq	_ZZNSt8__detail18__to_chars_10_implIjEEvPcjT_E8__digits@GOTPCREL(%rip), %r8
.L169:
	movl	%ecx, %edx
	imulq	$1374389535, %rdx, %rdx
	shrq	$37, %rdx
	imull	$100, %edx, %r9d
	movl	%ecx, %eax
	subl	%r9d, %eax
	addl	%eax, %eax
	movl	%ecx, %r9d
	movl	%edx, %ecx
	movl	%esi, %edx
	leal	1(%rax), %r10d
	movzbl	(%r8,%r10), %r10d
	movb	%r10b, (%rdi,%rdx)
	leal	-1(%rsi), %edx
	movl	%eax, %eax
	movzbl	(%r8,%rax), %eax
	movb	%al, (%rdi,%rdx)
	subl	$2, %esi
	cmpl	$9999, %r9d
	ja	.L169
.L168:
	leal	48(%rcx), %eax
	cmpl	$9, %ecx
	jbe	.L171
	addl	%ecx, %ecx
	movq	_ZZNSt8__detail18__to_chars_10_implIjEEvPcjT_E8__digits@GOTPCREL(%rip), %rax
	leal	1(%rcx), %edx
	movzbl	(%rax,%rdx), %edx
	movb	%dl, 1(%rdi)
	movl	%ecx, %ecx
	movzbl	(%rax,%rcx), %eax
.L171:
	movb	%al, (%rdi)
	ret
	.cfi_endproc
.LFE3926:
	.size	_ZNSt8__detail18__to_chars_10_implIjEEvPcjT_, .-_ZNSt8__detail18__to_chars_10_implIjEEvPcjT_
	.section	.text._ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev,"axG",@progbits,_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED5Ev,comdat
	.align 2
	.weak	_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev
	.type	_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev, @function
_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev:
.LFB4088:
	.cfi_startproc
	movq	(%rdi), %rax
	testq	%rax, %rax
	je	.L176
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	16(%rdi), %rsi
	subq	%rax, %rsi
	movq	%rax, %rdi
	call	_ZdlPvm@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L176:
	ret
	.cfi_endproc
.LFE4088:
	.size	_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev, .-_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev
	.weak	_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED1Ev
	.set	_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED1Ev,_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev
	.section	.rodata._ZNSt6vectorISt4pairIiiESaIS1_EE12emplace_backIJRKiiEEERS1_DpOT_.str1.1,"aMS",@progbits,1
.LC0:
	.string	"vector::_M_realloc_insert"
	.section	.text._ZNSt6vectorISt4pairIiiESaIS1_EE12emplace_backIJRKiiEEERS1_DpOT_,"axG",@progbits,_ZNSt6vectorISt4pairIiiESaIS1_EE12emplace_backIJRKiiEEERS1_DpOT_,comdat
	.align 2
	.weak	_ZNSt6vectorISt4pairIiiESaIS1_EE12emplace_backIJRKiiEEERS1_DpOT_
	.type	_ZNSt6vectorISt4pairIiiESaIS1_EE12emplace_backIJRKiiEEERS1_DpOT_, @function
_ZNSt6vectorISt4pairIiiESaIS1_EE12emplace_backIJRKiiEEERS1_DpOT_:
.LFB4147:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, %rbx
	movq	%rsi, %r13
	movq	%rdx, %r12
	movq	8(%rdi), %rbp
	cmpq	16(%rdi), %rbp
	je	.L180
	movl	(%rsi), %eax
	movl	%eax, 0(%rbp)
	movl	(%rdx), %eax
	movl	%eax, 4(%rbp)
	addq	$8, 8(%rdi)
.L181:
	movq	8(%rbx), %rax
	subq	$8, %rax
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L180:
	.cfi_restore_state
	movq	(%rdi), %r14
	movq	%rbp, %rax
	subq	%r14, %rax
	movq	%rax, 8(%rsp)
	sarq	$3, %rax
	movabsq	$1152921504606846975, %rdx
	cmpq	%rdx, %rax
	je	.L195
	cmpq	%r14, %rbp
	movl	$1, %edx
	cmovne	%rax, %rdx
	addq	%rdx, %rax
	jc	.L190
	movabsq	$1152921504606846975, %rdx
	cmpq	%rdx, %rax
	cmovbe	%rax, %rdx
	movq	%rdx, (%rsp)
	movl	$0, %r15d
	testq	%rax, %rax
	je	.L185
	jmp	.L184
.L195:
	leaq	.LC0(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L190:
	movabsq	$1152921504606846975, %rax
	movq	%rax, (%rsp)
.L184:
	movq	(%rsp), %rax
	leaq	0(,%rax,8), %rdi
	call	_Znwm@PLT
	movq	%rax, %r15
.L185:
	movq	8(%rsp), %rax
	addq	%r15, %rax
	movl	0(%r13), %edx
	movl	%edx, (%rax)
	movl	(%r12), %edx
	movl	%edx, 4(%rax)
	cmpq	%r14, %rbp
	je	.L192
	movq	%r15, %rdx
	movq	%r14, %rax
.L187:
	movq	(%rax), %rcx
	movq	%rcx, (%rdx)
	addq	$8, %rax
	addq	$8, %rdx
	cmpq	%rax, %rbp
	jne	.L187
	subq	%r14, %rbp
	addq	%r15, %rbp
.L186:
	addq	$8, %rbp
	testq	%r14, %r14
	je	.L188
	movq	16(%rbx), %rsi
	subq	%r14, %rsi
	movq	%r14, %rdi
	call	_ZdlPvm@PLT
.L188:
	movq	%r15, (%rbx)
	movq	%rbp, 8(%rbx)
	movq	(%rsp), %rax
	leaq	(%r15,%rax,8), %rax
	movq	%rax, 16(%rbx)
	jmp	.L181
.L192:
	movq	%r15, %rbp
	jmp	.L186
	.cfi_endproc
.LFE4147:
	.size	_ZNSt6vectorISt4pairIiiESaIS1_EE12emplace_backIJRKiiEEERS1_DpOT_, .-_ZNSt6vectorISt4pairIiiESaIS1_EE12emplace_backIJRKiiEEERS1_DpOT_
	.section	.text._ZNSt12_Vector_baseIjSaIjEED2Ev,"axG",@progbits,_ZNSt12_Vector_baseIjSaIjEED5Ev,comdat
	.align 2
	.weak	_ZNSt12_Vector_baseIjSaIjEED2Ev
	.type	_ZNSt12_Vector_baseIjSaIjEED2Ev, @function
_ZNSt12_Vector_baseIjSaIjEED2Ev:
.LFB4162:
	.cfi_startproc
	movq	(%rdi), %rax
	testq	%rax, %rax
	je	.L199
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	16(%rdi), %rsi
	subq	%rax, %rsi
	movq	%rax, %rdi
	call	_ZdlPvm@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L199:
	ret
	.cfi_endproc
.LFE4162:
	.size	_ZNSt12_Vector_baseIjSaIjEED2Ev, .-_ZNSt12_Vector_baseIjSaIjEED2Ev
	.weak	_ZNSt12_Vector_baseIjSaIjEED1Ev
	.set	_ZNSt12_Vector_baseIjSaIjEED1Ev,_ZNSt12_Vector_baseIjSaIjEED2Ev
	.section	.text._ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED2Ev,"axG",@progbits,_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED5Ev,comdat
	.align 2
	.weak	_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED2Ev
	.type	_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED2Ev, @function
_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED2Ev:
.LFB4174:
	.cfi_startproc
	movq	(%rdi), %rax
	testq	%rax, %rax
	je	.L205
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	16(%rdi), %rsi
	subq	%rax, %rsi
	movq	%rax, %rdi
	call	_ZdlPvm@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L205:
	ret
	.cfi_endproc
.LFE4174:
	.size	_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED2Ev, .-_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED2Ev
	.weak	_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED1Ev
	.set	_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED1Ev,_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED2Ev
	.section	.text._ZNSt12_Vector_baseIhSaIhEED2Ev,"axG",@progbits,_ZNSt12_Vector_baseIhSaIhEED5Ev,comdat
	.align 2
	.weak	_ZNSt12_Vector_baseIhSaIhEED2Ev
	.type	_ZNSt12_Vector_baseIhSaIhEED2Ev, @function
_ZNSt12_Vector_baseIhSaIhEED2Ev:
.LFB4209:
	.cfi_startproc
	movq	(%rdi), %rax
	testq	%rax, %rax
	je	.L211
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	16(%rdi), %rsi
	subq	%rax, %rsi
	movq	%rax, %rdi
	call	_ZdlPvm@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L211:
	ret
	.cfi_endproc
.LFE4209:
	.size	_ZNSt12_Vector_baseIhSaIhEED2Ev, .-_ZNSt12_Vector_baseIhSaIhEED2Ev
	.weak	_ZNSt12_Vector_baseIhSaIhEED1Ev
	.set	_ZNSt12_Vector_baseIhSaIhEED1Ev,_ZNSt12_Vector_baseIhSaIhEED2Ev
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC1:
	.string	"basic_string: construction from null is not valid"
	.align 8
.LC2:
	.string	"%s: %d of %zu blocks at 7/8 of the cost cap or more, %d of 384 bits or more, the longest run %d blocks, the largest block %d bits, %d slices without a block near the cap"
	.text
	.globl	tb_cap_blocks
	.type	tb_cap_blocks, @function
tb_cap_blocks:
.LFB3765:
	.cfi_startproc
	.cfi_personality 0x9b,DW.ref.__gxx_personality_v0
	.cfi_lsda 0x1b,.LLSDA3765
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	movq	%rsp, %rbp
	.cfi_def_cfa_register 6
	pushq	%r15
	pushq	%r14
	pushq	%r13
	pushq	%r12
	pushq	%rbx
	subq	$408, %rsp
	.cfi_offset 15, -24
	.cfi_offset 14, -32
	.cfi_offset 13, -40
	.cfi_offset 12, -48
	.cfi_offset 3, -56
	movq	%rdi, %r15
	movq	%rdi, -448(%rbp)
	movl	%esi, %r13d
.LEHB0:
	call	_ZN2tb14working_configEv@PLT
	movdqu	(%rax), %xmm0
	movaps	%xmm0, -240(%rbp)
	movdqu	16(%rax), %xmm1
	movaps	%xmm1, -224(%rbp)
	movdqu	32(%rax), %xmm2
	movaps	%xmm2, -208(%rbp)
	movdqu	48(%rax), %xmm3
	movaps	%xmm3, -192(%rbp)
	movdqu	64(%rax), %xmm4
	movaps	%xmm4, -176(%rbp)
	movdqu	80(%rax), %xmm5
	movaps	%xmm5, -160(%rbp)
	movdqu	96(%rax), %xmm6
	movaps	%xmm6, -144(%rbp)
	movdqu	112(%rax), %xmm7
	movaps	%xmm7, -128(%rbp)
	movdqu	128(%rax), %xmm0
	movaps	%xmm0, -112(%rbp)
	movdqu	144(%rax), %xmm1
	movaps	%xmm1, -96(%rbp)
	movdqu	160(%rax), %xmm2
	movaps	%xmm2, -80(%rbp)
	movdqu	176(%rax), %xmm3
	movaps	%xmm3, -64(%rbp)
	call	_ZN2tb9mode_maskEv@PLT
	movl	(%rax), %eax
	movl	%eax, -60(%rbp)
	movl	-224(%rbp), %r14d
	leaq	-240(%rbp), %rbx
	movq	%rbx, %rdi
	call	_ZN2tb13window_heightERK9SchConfig@PLT
	movl	%eax, %r12d
	movq	%rbx, %rdi
	call	_ZN2tb12window_widthERK9SchConfig@PLT
.LEHE0:
	movl	%eax, -408(%rbp)
	leaq	-368(%rbp), %rax
	movq	%rax, -384(%rbp)
	testq	%r15, %r15
	je	.L243
	movslq	%r13d, %r13
	movq	-448(%rbp), %rdi
	call	strlen@PLT
	movq	%rax, %rbx
	movq	%rax, -392(%rbp)
	cmpq	$15, %rax
	ja	.L244
	cmpq	$1, %rax
	jne	.L218
	movq	-448(%rbp), %rax
	movzbl	(%rax), %eax
	movb	%al, -368(%rbp)
.L219:
	movq	-392(%rbp), %rax
	movq	%rax, -376(%rbp)
	movq	-384(%rbp), %rdx
	movb	$0, (%rdx,%rax)
	leaq	-288(%rbp), %rdi
	leaq	-384(%rbp), %rsi
	movq	%r13, %r9
	movl	%r14d, %r8d
	movl	%r12d, %ecx
	movl	-408(%rbp), %edx
.LEHB1:
	call	_ZN2tb10make_imageERKNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEEiiim@PLT
.LEHE1:
	jmp	.L245
.L243:
	leaq	.LC1(%rip), %rdi
.LEHB2:
	call	_ZSt19__throw_logic_errorPKc@PLT
.L244:
	leaq	-392(%rbp), %rsi
	leaq	-384(%rbp), %rdi
	movl	$0, %edx
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE9_M_createERmm@PLT
.LEHE2:
	movq	%rax, %rdi
	movq	%rax, -384(%rbp)
	movq	-392(%rbp), %rax
	movq	%rax, -368(%rbp)
.L217:
	movq	%rbx, %rdx
	movq	-448(%rbp), %rsi
	call	memcpy@PLT
	jmp	.L219
.L218:
	testq	%rax, %rax
	je	.L219
	leaq	-368(%rbp), %rdi
	jmp	.L217
.L245:
	movq	-384(%rbp), %rdi
	leaq	-368(%rbp), %rax
	cmpq	%rax, %rdi
	je	.L220
	movq	-368(%rbp), %rax
	leaq	1(%rax), %rsi
	call	_ZdlPvm@PLT
.L220:
	movq	$0, -320(%rbp)
	movq	$0, -312(%rbp)
	movq	$0, -304(%rbp)
	movq	$0, -352(%rbp)
	movq	$0, -344(%rbp)
	movq	$0, -336(%rbp)
	leaq	-352(%rbp), %rcx
	leaq	-320(%rbp), %rdx
	leaq	-272(%rbp), %rsi
	leaq	-240(%rbp), %rdi
.LEHB3:
	call	_Z10sch_encodeRK9SchConfigRKSt6vectorIjSaIjEERS2_IhSaIhEEPS2_I9BlockInfoSaISA_EE@PLT
	movq	-344(%rbp), %rdi
	movq	%rdi, %r14
	movq	-352(%rbp), %r12
	cmpq	%rdi, %r12
	je	.L221
	movq	%rdi, %rbx
	subq	%r12, %rbx
	movq	%rbx, %rax
	sarq	$2, %rax
	movabsq	$1495681951922396077, %rdx
	imulq	%rdx, %rax
	bsrq	%rax, %rax
	xorq	$63, %rax
	movl	$63, %edx
	subl	%eax, %edx
	movslq	%edx, %rdx
	addq	%rdx, %rdx
	movq	%rdi, %rsi
	movq	%r12, %rdi
	call	_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_T1_
	cmpq	$2368, %rbx
	jle	.L222
	leaq	2368(%r12), %rbx
	movq	%rbx, %rsi
	movq	%r12, %rdi
	call	_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_
	cmpq	%rbx, %r14
	je	.L221
.L224:
	movq	%rbx, %rdi
	call	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_T0_
	addq	$148, %rbx
	cmpq	%rbx, %r14
	jne	.L224
	jmp	.L221
.L222:
	movq	%r14, %rsi
	movq	%r12, %rdi
	call	_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZ13tb_cap_blocksEUlRKS2_SB_E_EEEvT_SE_T0_
.L221:
	movq	-352(%rbp), %rbx
	movq	-344(%rbp), %rax
	movq	%rax, -424(%rbp)
	cmpq	%rax, %rbx
	je	.L236
	movl	$0, %r13d
	movl	$0, %r15d
	movl	$0, %r12d
	movb	$1, -413(%rbp)
	movl	$-1, -412(%rbp)
	movl	$0, %r14d
	movl	$0, -428(%rbp)
	movl	$0, -436(%rbp)
	jmp	.L230
.L247:
	sall	$3, %eax
	movl	%eax, -432(%rbp)
	movl	20(%rcx), %esi
	leaq	-240(%rbp), %rdi
	call	_Z12sch_cost_capRK9SchConfigi@PLT
	movl	%eax, %edx
	leal	0(,%rax,8), %eax
	subl	%edx, %eax
	cmpl	%eax, -432(%rbp)
	jl	.L228
	addl	$1, -436(%rbp)
	movb	$1, -413(%rbp)
	jmp	.L228
.L237:
	movl	$0, %r12d
.L229:
	addq	$148, %rbx
	cmpq	%rbx, -424(%rbp)
	je	.L246
.L230:
	movq	%rbx, -408(%rbp)
	movl	(%rbx), %eax
	movl	-412(%rbp), %edx
	cmpl	%edx, %eax
	je	.L226
	cmpb	$1, -413(%rbp)
	adcl	$0, %r14d
	movl	%eax, -412(%rbp)
	movl	$0, %r12d
	movb	$0, -413(%rbp)
.L226:
	movq	-408(%rbp), %rcx
	movl	28(%rcx), %eax
	cmpl	%eax, %r13d
	cmovl	%eax, %r13d
	cmpl	$2, 8(%rcx)
	jbe	.L247
.L228:
	movq	-408(%rbp), %rax
	cmpl	$383, 28(%rax)
	jle	.L237
	addl	$1, -428(%rbp)
	addl	$1, %r12d
	cmpl	%r12d, %r15d
	cmovl	%r12d, %r15d
	jmp	.L229
.L246:
	cmpb	$1, -413(%rbp)
	adcl	$0, %r14d
.L225:
	movq	-344(%rbp), %rcx
	subq	-352(%rbp), %rcx
	sarq	$2, %rcx
	movabsq	$1495681951922396077, %rax
	imulq	%rax, %rcx
	pushq	%r14
	pushq	%r13
	movl	%r15d, %r9d
	movl	-428(%rbp), %r8d
	movl	-436(%rbp), %edx
	movq	-448(%rbp), %rsi
	leaq	.LC2(%rip), %rdi
	movl	$0, %eax
	.cfi_escape 0x2e,0x10
	call	_ZN2tb4noteEPKcz@PLT
.LEHE3:
	jmp	.L248
.L236:
	movl	$0, -428(%rbp)
	movl	$0, -436(%rbp)
	movl	$0, %r13d
	movl	$0, %r15d
	movl	$0, %r14d
	jmp	.L225
.L248:
	addq	$16, %rsp
	movq	-352(%rbp), %rdi
	testq	%rdi, %rdi
	je	.L231
	movq	-336(%rbp), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L231:
	movq	-320(%rbp), %rdi
	testq	%rdi, %rdi
	je	.L232
	movq	-304(%rbp), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L232:
	movq	-272(%rbp), %rdi
	testq	%rdi, %rdi
	je	.L214
	movq	-256(%rbp), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L214:
	movl	-436(%rbp), %eax
	leaq	-40(%rbp), %rsp
	popq	%rbx
	popq	%r12
	popq	%r13
	popq	%r14
	popq	%r15
	popq	%rbp
	.cfi_remember_state
	.cfi_def_cfa 7, 8
	ret
.L238:
	.cfi_restore_state
	movq	%rax, %rbx
	leaq	-384(%rbp), %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE10_M_disposeEv@PLT
	movq	%rbx, %rdi
.LEHB4:
	call	_Unwind_Resume@PLT
.L239:
	movq	%rax, %rbx
	leaq	-352(%rbp), %rdi
	call	_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev@PLT
	leaq	-320(%rbp), %rdi
	call	_ZNSt12_Vector_baseIhSaIhEED2Ev@PLT
	leaq	-272(%rbp), %rdi
	call	_ZNSt12_Vector_baseIjSaIjEED2Ev@PLT
	movq	%rbx, %rdi
	call	_Unwind_Resume@PLT
.LEHE4:
	.cfi_endproc
.LFE3765:
	.globl	__gxx_personality_v0
	.section	.gcc_except_table,"a",@progbits
.LLSDA3765:
	.byte	0xff
	.byte	0xff
	.byte	0x1
	.uleb128 .LLSDACSE3765-.LLSDACSB3765
.LLSDACSB3765:
	.uleb128 .LEHB0-.LFB3765
	.uleb128 .LEHE0-.LEHB0
	.uleb128 0
	.uleb128 0
	.uleb128 .LEHB1-.LFB3765
	.uleb128 .LEHE1-.LEHB1
	.uleb128 .L238-.LFB3765
	.uleb128 0
	.uleb128 .LEHB2-.LFB3765
	.uleb128 .LEHE2-.LEHB2
	.uleb128 0
	.uleb128 0
	.uleb128 .LEHB3-.LFB3765
	.uleb128 .LEHE3-.LEHB3
	.uleb128 .L239-.LFB3765
	.uleb128 0
	.uleb128 .LEHB4-.LFB3765
	.uleb128 .LEHE4-.LEHB4
	.uleb128 0
	.uleb128 0
.LLSDACSE3765:
	.text
	.size	tb_cap_blocks, .-tb_cap_blocks
	.section	.text._ZNSt12_Vector_baseIiSaIiEED2Ev,"axG",@progbits,_ZNSt12_Vector_baseIiSaIiEED5Ev,comdat
	.align 2
	.weak	_ZNSt12_Vector_baseIiSaIiEED2Ev
	.type	_ZNSt12_Vector_baseIiSaIiEED2Ev, @function
_ZNSt12_Vector_baseIiSaIiEED2Ev:
.LFB4233:
	.cfi_startproc
	movq	(%rdi), %rax
	testq	%rax, %rax
	je	.L252
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	16(%rdi), %rsi
	subq	%rax, %rsi
	movq	%rax, %rdi
	call	_ZdlPvm@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L252:
	ret
	.cfi_endproc
.LFE4233:
	.size	_ZNSt12_Vector_baseIiSaIiEED2Ev, .-_ZNSt12_Vector_baseIiSaIiEED2Ev
	.weak	_ZNSt12_Vector_baseIiSaIiEED1Ev
	.set	_ZNSt12_Vector_baseIiSaIiEED1Ev,_ZNSt12_Vector_baseIiSaIiEED2Ev
	.section	.text._ZNSt12_Vector_baseIaSaIaEED2Ev,"axG",@progbits,_ZNSt12_Vector_baseIaSaIaEED5Ev,comdat
	.align 2
	.weak	_ZNSt12_Vector_baseIaSaIaEED2Ev
	.type	_ZNSt12_Vector_baseIaSaIaEED2Ev, @function
_ZNSt12_Vector_baseIaSaIaEED2Ev:
.LFB4245:
	.cfi_startproc
	movq	(%rdi), %rax
	testq	%rax, %rax
	je	.L258
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	16(%rdi), %rsi
	subq	%rax, %rsi
	movq	%rax, %rdi
	call	_ZdlPvm@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L258:
	ret
	.cfi_endproc
.LFE4245:
	.size	_ZNSt12_Vector_baseIaSaIaEED2Ev, .-_ZNSt12_Vector_baseIaSaIaEED2Ev
	.weak	_ZNSt12_Vector_baseIaSaIaEED1Ev
	.set	_ZNSt12_Vector_baseIaSaIaEED1Ev,_ZNSt12_Vector_baseIaSaIaEED2Ev
	.section	.text._ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_,"axG",@progbits,_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_,comdat
	.align 2
	.weak	_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_
	.type	_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_, @function
_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_:
.LFB4379:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rsi, (%rsp)
	movq	%rdx, %r12
	movq	8(%rdi), %rax
	movq	%rax, 8(%rsp)
	movq	(%rdi), %r15
	subq	%r15, %rax
	sarq	$2, %rax
	movabsq	$1495681951922396077, %rdx
	imulq	%rdx, %rax
	movabsq	$62320081330099836, %rdx
	cmpq	%rdx, %rax
	je	.L278
	movq	%rdi, %r13
	cmpq	%r15, 8(%rsp)
	movl	$1, %edx
	cmovne	%rax, %rdx
	addq	%rdx, %rax
	jc	.L264
	movabsq	$62320081330099836, %r14
	cmpq	%r14, %rax
	cmovbe	%rax, %r14
	movq	(%rsp), %rbp
	subq	%r15, %rbp
	movl	$0, %ebx
	testq	%rax, %rax
	je	.L265
	jmp	.L272
.L278:
	leaq	.LC0(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L279:
	movq	%rbp, %rdx
	movq	%r15, %rsi
	movq	%rbx, %rdi
	call	memmove@PLT
	leaq	148(%rbx,%rbp), %r12
	movq	8(%rsp), %rbp
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jg	.L267
	addq	%rbp, %r12
	movq	16(%r13), %rsi
	subq	%r15, %rsi
	jmp	.L271
.L264:
	movq	(%rsp), %rbp
	subq	%r15, %rbp
	movabsq	$62320081330099836, %r14
.L272:
	leaq	(%r14,%r14,8), %rax
	leaq	(%r14,%rax,4), %rdi
	salq	$2, %rdi
	call	_Znwm@PLT
	movq	%rax, %rbx
.L265:
	movdqu	(%r12), %xmm0
	movups	%xmm0, (%rbx,%rbp)
	movdqu	16(%r12), %xmm1
	movups	%xmm1, 16(%rbx,%rbp)
	movdqu	32(%r12), %xmm2
	movups	%xmm2, 32(%rbx,%rbp)
	movdqu	48(%r12), %xmm3
	movups	%xmm3, 48(%rbx,%rbp)
	movdqu	64(%r12), %xmm4
	movups	%xmm4, 64(%rbx,%rbp)
	movdqu	80(%r12), %xmm5
	movups	%xmm5, 80(%rbx,%rbp)
	movdqu	96(%r12), %xmm6
	movups	%xmm6, 96(%rbx,%rbp)
	movdqu	112(%r12), %xmm7
	movups	%xmm7, 112(%rbx,%rbp)
	movdqu	128(%r12), %xmm0
	movups	%xmm0, 128(%rbx,%rbp)
	movl	144(%r12), %eax
	movl	%eax, 144(%rbx,%rbp)
	testq	%rbp, %rbp
	jg	.L279
	leaq	148(%rbx,%rbp), %r12
	movq	8(%rsp), %rbp
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jle	.L269
.L267:
	movq	%rbp, %rdx
	movq	(%rsp), %rsi
	movq	%r12, %rdi
	call	memcpy@PLT
.L269:
	addq	%rbp, %r12
	testq	%r15, %r15
	je	.L270
	movq	16(%r13), %rsi
	subq	%r15, %rsi
.L271:
	movq	%r15, %rdi
	call	_ZdlPvm@PLT
.L270:
	movq	%rbx, 0(%r13)
	movq	%r12, 8(%r13)
	leaq	(%r14,%r14,8), %rax
	leaq	(%r14,%rax,4), %rax
	leaq	(%rbx,%rax,4), %rax
	movq	%rax, 16(%r13)
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4379:
	.size	_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_, .-_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_
	.section	.text._ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E,"axG",@progbits,_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E,comdat
	.align 2
	.weak	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E
	.type	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E, @function
_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E:
.LFB4403:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbp
	movq	%rsi, %rbx
	testq	%rsi, %rsi
	je	.L280
.L282:
	movq	24(%rbx), %rsi
	movq	%rbp, %rdi
	call	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E@PLT
	movq	%rbx, %rdi
	movq	16(%rbx), %rbx
	movl	$40, %esi
	call	_ZdlPvm@PLT
	testq	%rbx, %rbx
	jne	.L282
.L280:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4403:
	.size	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E, .-_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E
	.section	.rodata._ZNSt6vectorI11SchDecTraceSaIS0_EE17_M_default_appendEm.str1.1,"aMS",@progbits,1
.LC3:
	.string	"vector::_M_default_append"
	.section	.text._ZNSt6vectorI11SchDecTraceSaIS0_EE17_M_default_appendEm,"axG",@progbits,_ZNSt6vectorI11SchDecTraceSaIS0_EE17_M_default_appendEm,comdat
	.align 2
	.weak	_ZNSt6vectorI11SchDecTraceSaIS0_EE17_M_default_appendEm
	.type	_ZNSt6vectorI11SchDecTraceSaIS0_EE17_M_default_appendEm, @function
_ZNSt6vectorI11SchDecTraceSaIS0_EE17_M_default_appendEm:
.LFB4471:
	.cfi_startproc
	testq	%rsi, %rsi
	je	.L303
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, %rbp
	movq	%rsi, %rbx
	movq	8(%rdi), %rdx
	movq	(%rdi), %r15
	movq	%rdx, %r14
	subq	%r15, %r14
	movq	%r14, %r12
	sarq	$2, %r12
	movabsq	$-2686419039860614313, %rsi
	imulq	%rsi, %r12
	movabsq	$22386825332171785, %rax
	subq	%r12, %rax
	movq	%rax, %rcx
	movq	16(%rdi), %rax
	subq	%rdx, %rax
	sarq	$2, %rax
	imulq	%rsi, %rax
	cmpq	%rbx, %rax
	jb	.L287
	movq	$0, (%rdx)
	leaq	412(%rdx), %r8
	movq	$0, 404(%rdx)
	leaq	8(%rdx), %rdi
	andq	$-8, %rdi
	movq	%rdx, %rcx
	subq	%rdi, %rcx
	addl	$412, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	movq	%r8, %rax
	subq	$1, %rbx
	jne	.L306
.L288:
	movq	%rax, 8(%rbp)
.L285:
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L306:
	.cfi_restore_state
	imulq	$412, %rbx, %rbx
	leaq	(%r8,%rbx), %r9
	movq	%r8, %rcx
.L289:
	movq	(%rdx), %rax
	movq	%rax, (%rcx)
	leaq	412(%rcx), %rax
	movq	404(%rdx), %rsi
	movq	%rsi, 404(%rcx)
	leaq	8(%rcx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	movq	%rdx, %rsi
	subq	%rcx, %rsi
	addl	$412, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	movq	%rax, %rcx
	cmpq	%rax, %r9
	jne	.L289
	subq	%rdx, %r9
	leaq	-824(%r9), %rax
	shrq	$2, %rax
	movabsq	$1925266978566773591, %rdx
	imulq	%rdx, %rax
	movabsq	$4611686018427387903, %rdx
	andq	%rdx, %rax
	addq	$1, %rax
	imulq	$412, %rax, %rax
	addq	%r8, %rax
	jmp	.L288
.L287:
	cmpq	%rbx, %rcx
	jb	.L307
	cmpq	%r12, %rbx
	movq	%r12, %rax
	cmovnb	%rbx, %rax
	addq	%r12, %rax
	jc	.L298
	movabsq	$22386825332171785, %rdx
	cmpq	%rdx, %rax
	cmovbe	%rax, %rdx
	movq	%rdx, 8(%rsp)
	movl	$0, %r13d
	testq	%rax, %rax
	je	.L292
	jmp	.L291
.L307:
	leaq	.LC3(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L298:
	movabsq	$22386825332171785, %rax
	movq	%rax, 8(%rsp)
.L291:
	imulq	$412, 8(%rsp), %rdi
	call	_Znwm@PLT
	movq	%rax, %r13
.L292:
	leaq	0(%r13,%r14), %rdx
	movq	$0, (%rdx)
	movq	$0, 404(%rdx)
	leaq	8(%rdx), %rdi
	andq	$-8, %rdi
	movq	%rdx, %rcx
	subq	%rdi, %rcx
	addl	$412, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	movq	%rbx, %r8
	subq	$1, %r8
	jne	.L308
.L293:
	testq	%r14, %r14
	jg	.L309
	testq	%r15, %r15
	je	.L297
	movq	16(%rbp), %rsi
	subq	%r15, %rsi
	jmp	.L296
.L308:
	leaq	412(%rdx), %rcx
	imulq	$412, %r8, %r8
	addq	%rcx, %r8
.L294:
	movq	(%rdx), %rax
	movq	%rax, (%rcx)
	leaq	412(%rcx), %rax
	movq	404(%rdx), %rsi
	movq	%rsi, 404(%rcx)
	leaq	8(%rcx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	movq	%rdx, %rsi
	subq	%rcx, %rsi
	addl	$412, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	movq	%rax, %rcx
	cmpq	%rax, %r8
	jne	.L294
	jmp	.L293
.L309:
	movq	%r14, %rdx
	movq	%r15, %rsi
	movq	%r13, %rdi
	call	memmove@PLT
	movq	16(%rbp), %rsi
	subq	%r15, %rsi
.L296:
	movq	%r15, %rdi
	call	_ZdlPvm@PLT
.L297:
	movq	%r13, 0(%rbp)
	addq	%r12, %rbx
	imulq	$412, %rbx, %rbx
	addq	%r13, %rbx
	movq	%rbx, 8(%rbp)
	imulq	$412, 8(%rsp), %rax
	addq	%rax, %r13
	movq	%r13, 16(%rbp)
	jmp	.L285
.L303:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	.cfi_restore 15
	ret
	.cfi_endproc
.LFE4471:
	.size	_ZNSt6vectorI11SchDecTraceSaIS0_EE17_M_default_appendEm, .-_ZNSt6vectorI11SchDecTraceSaIS0_EE17_M_default_appendEm
	.text
	.type	_ZN2tb12_GLOBAL__N_111parse_sliceERK9SchConfigRKSt6vectorIhSaIhEEi, @function
_ZN2tb12_GLOBAL__N_111parse_sliceERK9SchConfigRKSt6vectorIhSaIhEEi:
.LFB3711:
	.cfi_startproc
	.cfi_personality 0x9b,DW.ref.__gxx_personality_v0
	.cfi_lsda 0x1b,.LLSDA3711
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	movq	%rsp, %rbp
	.cfi_def_cfa_register 6
	pushq	%r15
	pushq	%r14
	pushq	%r13
	pushq	%r12
	pushq	%rbx
	subq	$176, %rsp
	.cfi_offset 15, -24
	.cfi_offset 14, -32
	.cfi_offset 13, -40
	.cfi_offset 12, -48
	.cfi_offset 3, -56
	movq	%rdi, %rbx
	movq	%rsi, %rdi
	movq	%rdx, %rsi
	movl	%ecx, %r12d
	movq	$0, -112(%rbp)
	movq	$0, -104(%rbp)
	movq	$0, -96(%rbp)
	movq	$0, -144(%rbp)
	movq	$0, -136(%rbp)
	movq	$0, -128(%rbp)
	movq	$0, -176(%rbp)
	movq	$0, -168(%rbp)
	movq	$0, -160(%rbp)
	movb	$0, -177(%rbp)
	leaq	-144(%rbp), %rcx
	leaq	-112(%rbp), %rdx
	pushq	$0
	leaq	-177(%rbp), %r9
	leaq	-176(%rbp), %r8
.LEHB5:
	.cfi_escape 0x2e,0x10
	call	_Z16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS2_IjSaIjEEPS2_I9BlockInfoSaISA_EEPS2_I11SchDecTraceSaISE_EEPbSI_@PLT
.LEHE5:
	movq	%rbx, %r15
	addq	$16, %rsp
	movq	$0, (%rbx)
	movq	$0, 8(%rbx)
	movq	$0, 16(%rbx)
	movq	$0, 24(%rbx)
	movq	$0, 32(%rbx)
	movq	$0, 40(%rbx)
	movq	$0, -80(%rbp)
	movq	$0, -72(%rbp)
	movq	$0, -64(%rbp)
	movq	-144(%rbp), %rbx
	movq	-136(%rbp), %r13
	cmpq	%r13, %rbx
	jne	.L314
	movl	$0, %r14d
	movl	$0, %r13d
	jmp	.L311
.L341:
	movdqu	(%rbx), %xmm0
	movups	%xmm0, (%rsi)
	movdqu	16(%rbx), %xmm1
	movups	%xmm1, 16(%rsi)
	movdqu	32(%rbx), %xmm2
	movups	%xmm2, 32(%rsi)
	movdqu	48(%rbx), %xmm3
	movups	%xmm3, 48(%rsi)
	movdqu	64(%rbx), %xmm4
	movups	%xmm4, 64(%rsi)
	movdqu	80(%rbx), %xmm5
	movups	%xmm5, 80(%rsi)
	movdqu	96(%rbx), %xmm6
	movups	%xmm6, 96(%rsi)
	movdqu	112(%rbx), %xmm7
	movups	%xmm7, 112(%rsi)
	movdqu	128(%rbx), %xmm0
	movups	%xmm0, 128(%rsi)
	movl	144(%rbx), %eax
	movl	%eax, 144(%rsi)
	addq	$148, %rsi
	movq	%rsi, -72(%rbp)
.L312:
	addq	$148, %rbx
	cmpq	%rbx, %r13
	je	.L340
.L314:
	movq	%rbx, %rdx
	cmpl	(%rbx), %r12d
	jne	.L312
	movq	-72(%rbp), %rsi
	cmpq	-64(%rbp), %rsi
	jne	.L341
	leaq	-80(%rbp), %rdi
.LEHB6:
	.cfi_escape 0x2e,0
	call	_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_@PLT
.LEHE6:
	jmp	.L312
.L340:
	movq	-72(%rbp), %r13
	movq	-80(%rbp), %r14
	cmpq	%r14, %r13
	je	.L332
	movq	%r13, %rbx
	subq	%r14, %rbx
	movq	%rbx, %rax
	sarq	$2, %rax
	movabsq	$1495681951922396077, %rdx
	imulq	%rdx, %rax
	bsrq	%rax, %rax
	xorq	$63, %rax
	movl	$63, %edx
	subl	%eax, %edx
	movslq	%edx, %rdx
	addq	%rdx, %rdx
	movq	%r13, %rsi
	movq	%r14, %rdi
	call	_ZSt16__introsort_loopIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElNS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_T1_
	cmpq	$2368, %rbx
	jle	.L315
	leaq	2368(%r14), %rbx
	movq	%rbx, %rsi
	movq	%r14, %rdi
	call	_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_
	cmpq	%rbx, %r13
	je	.L311
.L317:
	movq	%rbx, %rdi
	call	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_T0_
	addq	$148, %rbx
	cmpq	%rbx, %r13
	jne	.L317
	jmp	.L311
.L315:
	movq	%r13, %rsi
	movq	%r14, %rdi
	call	_ZSt16__insertion_sortIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops15_Iter_comp_iterIZN2tb12_GLOBAL__N_112slice_blocksERKS6_iEUlRKS2_SF_E_EEEvT_SI_T0_
	jmp	.L311
.L332:
	movq	%r14, %r13
.L311:
	movq	(%r15), %rdi
	movq	16(%r15), %rsi
	movq	%r14, (%r15)
	movq	%r13, 8(%r15)
	movq	-64(%rbp), %rax
	movq	%rax, 16(%r15)
	testq	%rdi, %rdi
	je	.L319
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L319:
	movq	8(%r15), %rsi
	subq	(%r15), %rsi
	sarq	$2, %rsi
	movabsq	$1495681951922396077, %rax
	imulq	%rax, %rsi
	movq	32(%r15), %rcx
	movq	24(%r15), %rdx
	movq	%rcx, %rax
	subq	%rdx, %rax
	sarq	$2, %rax
	movabsq	$-2686419039860614313, %rdi
	imulq	%rdi, %rax
	cmpq	%rsi, %rax
	jb	.L342
	cmpq	%rax, %rsi
	jnb	.L323
	imulq	$412, %rsi, %rsi
	addq	%rsi, %rdx
	cmpq	%rdx, %rcx
	je	.L323
	movq	%rdx, 32(%r15)
.L323:
	movq	-176(%rbp), %r8
	movq	-168(%rbp), %rdx
	cmpq	%r8, %rdx
	je	.L324
	movq	%r8, %rax
	movabsq	$-2686419039860614313, %r9
	jmp	.L326
.L335:
	movq	%rax, %rbx
	leaq	-80(%rbp), %rdi
	call	_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev@PLT
.L321:
	leaq	24(%r15), %rdi
	call	_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED2Ev@PLT
	movq	%r15, %rdi
	call	_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev@PLT
.L330:
	leaq	-176(%rbp), %rdi
	call	_ZNSt12_Vector_baseI11SchDecTraceSaIS0_EED2Ev@PLT
	leaq	-144(%rbp), %rdi
	call	_ZNSt12_Vector_baseI9BlockInfoSaIS0_EED2Ev@PLT
	leaq	-112(%rbp), %rdi
	call	_ZNSt12_Vector_baseIjSaIjEED2Ev@PLT
	movq	%rbx, %rdi
.LEHB7:
	call	_Unwind_Resume@PLT
.LEHE7:
.L342:
	subq	%rax, %rsi
	leaq	24(%r15), %rdi
.LEHB8:
	call	_ZNSt6vectorI11SchDecTraceSaIS0_EE17_M_default_appendEm@PLT
.LEHE8:
	jmp	.L323
.L325:
	addq	$412, %rax
	cmpq	%rax, %rdx
	je	.L324
.L326:
	movq	%rax, %rsi
	cmpl	%r12d, (%rax)
	jne	.L325
	movl	12(%rax), %r10d
	testl	%r10d, %r10d
	js	.L325
	movq	24(%r15), %rcx
	movq	32(%r15), %rdi
	movq	%rdi, -200(%rbp)
	subq	%rcx, %rdi
	sarq	$2, %rdi
	imulq	%r9, %rdi
	cmpl	%edi, %r10d
	jge	.L325
	movslq	%r10d, %r10
	imulq	$412, %r10, %r10
	addq	%r10, %rcx
	movq	(%rax), %rdi
	movq	%rdi, (%rcx)
	movq	404(%rax), %rdi
	movq	%rdi, 404(%rcx)
	leaq	8(%rcx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	subq	%rcx, %rsi
	addl	$412, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	jmp	.L325
.L324:
	testq	%r8, %r8
	je	.L327
	movq	-160(%rbp), %rsi
	subq	%r8, %rsi
	movq	%r8, %rdi
	call	_ZdlPvm@PLT
.L327:
	movq	-144(%rbp), %rdi
	testq	%rdi, %rdi
	je	.L328
	movq	-128(%rbp), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L328:
	movq	-112(%rbp), %rdi
	testq	%rdi, %rdi
	je	.L310
	movq	-96(%rbp), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L310:
	movq	%r15, %rax
	leaq	-40(%rbp), %rsp
	popq	%rbx
	popq	%r12
	popq	%r13
	popq	%r14
	popq	%r15
	popq	%rbp
	.cfi_remember_state
	.cfi_def_cfa 7, 8
	ret
.L334:
	.cfi_restore_state
	movq	%rax, %rbx
	jmp	.L321
.L333:
	movq	%rax, %rbx
	jmp	.L330
	.cfi_endproc
.LFE3711:
	.section	.gcc_except_table
.LLSDA3711:
	.byte	0xff
	.byte	0xff
	.byte	0x1
	.uleb128 .LLSDACSE3711-.LLSDACSB3711
.LLSDACSB3711:
	.uleb128 .LEHB5-.LFB3711
	.uleb128 .LEHE5-.LEHB5
	.uleb128 .L333-.LFB3711
	.uleb128 0
	.uleb128 .LEHB6-.LFB3711
	.uleb128 .LEHE6-.LEHB6
	.uleb128 .L335-.LFB3711
	.uleb128 0
	.uleb128 .LEHB7-.LFB3711
	.uleb128 .LEHE7-.LEHB7
	.uleb128 0
	.uleb128 0
	.uleb128 .LEHB8-.LFB3711
	.uleb128 .LEHE8-.LEHB8
	.uleb128 .L334-.LFB3711
	.uleb128 0
.LLSDACSE3711:
	.text
	.size	_ZN2tb12_GLOBAL__N_111parse_sliceERK9SchConfigRKSt6vectorIhSaIhEEi, .-_ZN2tb12_GLOBAL__N_111parse_sliceERK9SchConfigRKSt6vectorIhSaIhEEi
	.section	.text._ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_,"axG",@progbits,_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_,comdat
	.align 2
	.weak	_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_
	.type	_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_, @function
_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_:
.LFB4683:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rsi, (%rsp)
	movq	%rdx, 8(%rsp)
	movq	8(%rdi), %rbp
	movq	(%rdi), %r13
	movq	%rbp, %rax
	subq	%r13, %rax
	sarq	$2, %rax
	movabsq	$2305843009213693951, %rdx
	cmpq	%rdx, %rax
	je	.L360
	movq	%rdi, %rbx
	cmpq	%r13, %rbp
	movl	$1, %edx
	cmovne	%rax, %rdx
	addq	%rdx, %rax
	jc	.L346
	movabsq	$2305843009213693951, %r14
	cmpq	%r14, %rax
	cmovbe	%rax, %r14
	movq	(%rsp), %r15
	subq	%r13, %r15
	movl	$0, %r12d
	testq	%rax, %rax
	je	.L347
	jmp	.L354
.L360:
	leaq	.LC0(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L361:
	movq	%r15, %rdx
	movq	%r13, %rsi
	movq	%r12, %rdi
	call	memmove@PLT
	leaq	4(%r12,%r15), %r15
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jg	.L349
	addq	%rbp, %r15
	movq	16(%rbx), %rsi
	subq	%r13, %rsi
	jmp	.L353
.L346:
	movq	(%rsp), %r15
	subq	%r13, %r15
	movabsq	$2305843009213693951, %r14
.L354:
	leaq	0(,%r14,4), %rdi
	call	_Znwm@PLT
	movq	%rax, %r12
.L347:
	movq	8(%rsp), %rax
	movl	(%rax), %eax
	movl	%eax, (%r12,%r15)
	testq	%r15, %r15
	jg	.L361
	leaq	4(%r12,%r15), %r15
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jle	.L351
.L349:
	movq	%rbp, %rdx
	movq	(%rsp), %rsi
	movq	%r15, %rdi
	call	memcpy@PLT
.L351:
	addq	%rbp, %r15
	testq	%r13, %r13
	je	.L352
	movq	16(%rbx), %rsi
	subq	%r13, %rsi
.L353:
	movq	%r13, %rdi
	call	_ZdlPvm@PLT
.L352:
	movq	%r12, (%rbx)
	movq	%r15, 8(%rbx)
	leaq	(%r12,%r14,4), %rax
	movq	%rax, 16(%rbx)
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4683:
	.size	_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_, .-_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_
	.section	.text._ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_,"axG",@progbits,_ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_,comdat
	.align 2
	.weak	_ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_
	.type	_ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_, @function
_ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_:
.LFB4444:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	movq	8(%rdi), %rax
	cmpq	16(%rdi), %rax
	je	.L363
	movl	(%rsi), %edx
	movl	%edx, (%rax)
	addq	$4, 8(%rdi)
.L364:
	movq	8(%rbx), %rax
	subq	$4, %rax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L363:
	.cfi_restore_state
	movq	%rsi, %rdx
	movq	%rax, %rsi
	call	_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_@PLT
	jmp	.L364
	.cfi_endproc
.LFE4444:
	.size	_ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_, .-_ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_
	.text
	.type	_ZN2tb12_GLOBAL__N_111append_codeERSt6vectorIiSaIiEEiii, @function
_ZN2tb12_GLOBAL__N_111append_codeERSt6vectorIiSaIiEEiii:
.LFB3710:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, %rbp
	movl	%esi, %r14d
	movl	%edx, %r13d
	movl	%ecx, %r12d
	testl	%esi, %esi
	jle	.L367
	movl	$0, %ebx
	leaq	4(%rsp), %r15
.L368:
	movl	$1, 4(%rsp)
	movq	%r15, %rsi
	movq	%rbp, %rdi
	call	_ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_@PLT
	addl	$1, %ebx
	cmpl	%ebx, %r14d
	jne	.L368
.L367:
	cmpl	$7, %r14d
	jle	.L375
.L369:
	testl	%r12d, %r12d
	jle	.L366
	movl	$0, %ebx
	leaq	12(%rsp), %r14
.L371:
	movl	%r13d, %eax
	movl	%ebx, %ecx
	sarl	%cl, %eax
	andl	$1, %eax
	movl	%eax, 12(%rsp)
	movq	%r14, %rsi
	movq	%rbp, %rdi
	call	_ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_@PLT
	addl	$1, %ebx
	cmpl	%ebx, %r12d
	jne	.L371
.L366:
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L375:
	.cfi_restore_state
	movl	$0, 8(%rsp)
	leaq	8(%rsp), %rsi
	movq	%rbp, %rdi
	call	_ZNSt6vectorIiSaIiEE12emplace_backIJiEEERiDpOT_@PLT
	jmp	.L369
	.cfi_endproc
.LFE3710:
	.size	_ZN2tb12_GLOBAL__N_111append_codeERSt6vectorIiSaIiEEiii, .-_ZN2tb12_GLOBAL__N_111append_codeERSt6vectorIiSaIiEEiii
	.section	.text._ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_,"axG",@progbits,_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_,comdat
	.align 2
	.weak	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_
	.type	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_, @function
_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_:
.LFB4804:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rsi, %rbp
	movq	16(%rdi), %rbx
	testq	%rbx, %rbx
	je	.L389
	movl	(%rsi), %ecx
	movl	$0, %r8d
	movl	$1, %esi
	jmp	.L381
.L389:
	leaq	8(%rdi), %rbx
.L378:
	cmpq	%rbx, 24(%rdi)
	je	.L386
	movq	%rbx, %rdi
	call	_ZSt18_Rb_tree_decrementPSt18_Rb_tree_node_base@PLT
	movq	%rbx, %rcx
	movq	%rax, %rbx
	jmp	.L382
.L379:
	movq	24(%rbx), %rax
	movl	%r8d, %edx
.L380:
	testq	%rax, %rax
	je	.L390
	movq	%rax, %rbx
.L381:
	cmpl	32(%rbx), %ecx
	jge	.L379
	movq	16(%rbx), %rax
	movl	%esi, %edx
	jmp	.L380
.L390:
	movq	%rbx, %rcx
	testb	%dl, %dl
	jne	.L378
.L382:
	movl	32(%rbx), %eax
	cmpl	0(%rbp), %eax
	movl	$0, %edx
	cmovge	%rdx, %rcx
	movl	$0, %eax
	cmovl	%rax, %rbx
.L383:
	movq	%rbx, %rax
	movq	%rcx, %rdx
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L386:
	.cfi_restore_state
	movq	%rbx, %rcx
	movl	$0, %ebx
	jmp	.L383
	.cfi_endproc
.LFE4804:
	.size	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_, .-_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_
	.section	.text._ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE29_M_get_insert_hint_unique_posESt23_Rb_tree_const_iteratorIS2_ERS1_,"axG",@progbits,_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE29_M_get_insert_hint_unique_posESt23_Rb_tree_const_iteratorIS2_ERS1_,comdat
	.align 2
	.weak	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE29_M_get_insert_hint_unique_posESt23_Rb_tree_const_iteratorIS2_ERS1_
	.type	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE29_M_get_insert_hint_unique_posESt23_Rb_tree_const_iteratorIS2_ERS1_, @function
_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE29_M_get_insert_hint_unique_posESt23_Rb_tree_const_iteratorIS2_ERS1_:
.LFB4645:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movq	%rdi, %rbp
	movq	%rdx, %r12
	leaq	8(%rdi), %rax
	cmpq	%rax, %rsi
	je	.L404
	movq	%rsi, %rbx
	movl	(%rdx), %r13d
	movl	32(%rsi), %eax
	cmpl	%r13d, %eax
	jle	.L395
	movq	24(%rdi), %rdx
	movq	%rdx, %rax
	cmpq	%rsi, %rdx
	je	.L394
	movq	%rsi, %rdi
	call	_ZSt18_Rb_tree_decrementPSt18_Rb_tree_node_base@PLT
	movq	%rax, %rdx
	cmpl	%r13d, 32(%rax)
	jge	.L397
	movq	%rbx, %rax
	cmpq	$0, 24(%rdx)
	movl	$0, %ecx
	cmove	%rcx, %rax
	cmovne	%rbx, %rdx
	jmp	.L394
.L404:
	cmpq	$0, 40(%rdi)
	je	.L393
	movq	32(%rdi), %rdx
	movl	32(%rdx), %eax
	cmpl	%eax, (%r12)
	jle	.L393
	movl	$0, %eax
	jmp	.L394
.L393:
	movq	%r12, %rsi
	movq	%rbp, %rdi
	call	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_@PLT
.L394:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L397:
	.cfi_restore_state
	movq	%r12, %rsi
	movq	%rbp, %rdi
	call	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_@PLT
	jmp	.L394
.L395:
	jge	.L399
	movq	32(%rdi), %rdx
	movl	$0, %eax
	cmpq	%rsi, %rdx
	je	.L394
	movq	%rsi, %rdi
	call	_ZSt18_Rb_tree_incrementPSt18_Rb_tree_node_base@PLT
	movq	%rax, %rdx
	cmpl	32(%rax), %r13d
	jge	.L401
	cmpq	$0, 24(%rbx)
	movl	$0, %ecx
	cmove	%rcx, %rax
	cmove	%rbx, %rdx
	jmp	.L394
.L401:
	movq	%r12, %rsi
	movq	%rbp, %rdi
	call	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE24_M_get_insert_unique_posERS1_@PLT
	jmp	.L394
.L399:
	movq	%rsi, %rax
	movl	$0, %edx
	jmp	.L394
	.cfi_endproc
.LFE4645:
	.size	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE29_M_get_insert_hint_unique_posESt23_Rb_tree_const_iteratorIS2_ERS1_, .-_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE29_M_get_insert_hint_unique_posESt23_Rb_tree_const_iteratorIS2_ERS1_
	.text
	.type	_ZN2tb12_GLOBAL__N_115write_substreamERK9SchConfigRK12SchSlotTraceRNS0_6StreamEiiRKSt6vectorIiSaIiEE, @function
_ZN2tb12_GLOBAL__N_115write_substreamERK9SchConfigRK12SchSlotTraceRNS0_6StreamEiiRKSt6vectorIiSaIiEE:
.LFB3681:
	.cfi_startproc
	.cfi_personality 0x9b,DW.ref.__gxx_personality_v0
	.cfi_lsda 0x1b,.LLSDA3681
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$168, %rsp
	.cfi_def_cfa_offset 224
	movq	%rdi, 8(%rsp)
	movq	%rsi, %rbp
	movq	%rdx, %r15
	movl	%ecx, 40(%rsp)
	movl	%r8d, %r13d
	movq	%r9, %r12
	movl	$0, 104(%rsp)
	movq	$0, 112(%rsp)
	leaq	104(%rsp), %rax
	movq	%rax, 120(%rsp)
	movq	%rax, 128(%rsp)
	movq	$0, 136(%rsp)
	movl	$0, %ebx
	movq	%rax, 16(%rsp)
	movq	(%rsi), %rax
	cmpq	%rax, 8(%rsi)
	jne	.L406
.L407:
	movq	$0, 64(%rsp)
	movq	$0, 72(%rsp)
	movq	$0, 80(%rsp)
	movq	(%r12), %rax
	cmpq	%rax, 8(%r12)
	je	.L436
	movl	$0, %ebx
	leaq	104(%rsp), %rbp
	jmp	.L423
.L453:
	movq	24(%rbp), %rax
	leaq	(%rax,%rbx,4), %rax
	movq	%rax, %rdi
	movq	%rax, 24(%rsp)
	movq	112(%rsp), %rax
	testq	%rax, %rax
	je	.L434
	movl	(%rdi), %edx
	movq	16(%rsp), %r14
	jmp	.L411
.L450:
	movq	%rax, %r14
	movq	16(%rax), %rax
.L410:
	testq	%rax, %rax
	je	.L449
.L411:
	cmpl	%edx, 32(%rax)
	jge	.L450
	movq	24(%rax), %rax
	jmp	.L410
.L449:
	movq	16(%rsp), %rax
	cmpq	%rax, %r14
	je	.L435
	cmpl	%edx, 32(%r14)
	jle	.L412
.L408:
	movq	%r14, 32(%rsp)
	movl	$40, %edi
.LEHB9:
	call	_Znwm@PLT
	jmp	.L451
.L434:
	leaq	104(%rsp), %r14
	jmp	.L408
.L435:
	leaq	104(%rsp), %r14
	jmp	.L408
.L451:
	movq	%rax, %r14
	movq	24(%rsp), %rax
	movl	(%rax), %eax
	movl	%eax, 44(%rsp)
	movl	%eax, 32(%r14)
	movl	$0, 36(%r14)
	leaq	32(%r14), %rdx
	leaq	96(%rsp), %rdi
	movq	32(%rsp), %rsi
	call	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE29_M_get_insert_hint_unique_posESt23_Rb_tree_const_iteratorIS2_ERS1_@PLT
	movq	%rax, %rdi
	movq	%rax, 24(%rsp)
	testq	%rdx, %rdx
	je	.L413
	leaq	104(%rsp), %rax
	cmpq	%rax, %rdx
	sete	%al
	testq	%rdi, %rdi
	setne	%cl
	orb	%cl, %al
	je	.L452
.L414:
	leaq	104(%rsp), %rcx
	movzbl	%al, %edi
	movq	%r14, %rsi
	call	_ZSt29_Rb_tree_insert_and_rebalancebPSt18_Rb_tree_node_baseS0_RS_@PLT
	addq	$1, 136(%rsp)
.L412:
	movl	%ebx, 36(%r14)
	jmp	.L417
.L452:
	movl	44(%rsp), %eax
	cmpl	32(%rdx), %eax
	setl	%al
	jmp	.L414
.L413:
	movl	$40, %esi
	movq	%r14, %rdi
	call	_ZdlPvm@PLT
	movq	24(%rsp), %r14
	jmp	.L412
.L454:
	cmpl	%ebx, %eax
	jle	.L407
	movq	0(%rbp), %rax
	movsbl	(%rax,%rbx), %eax
	movl	40(%rsp), %edi
	cmpl	%edi, %eax
	je	.L453
.L417:
	addq	$1, %rbx
	movq	8(%rbp), %rax
	subq	0(%rbp), %rax
	cmpq	%rax, %rbx
	jnb	.L407
.L406:
	movq	8(%rsp), %rdi
	call	_Z6sch_nsRK9SchConfig@PLT
.LEHE9:
	jmp	.L454
.L420:
	movq	24(%rax), %rax
.L421:
	testq	%rax, %rax
	je	.L455
.L422:
	cmpl	32(%rax), %edx
	jg	.L420
	movq	%rax, %rsi
	movq	16(%rax), %rax
	jmp	.L421
.L455:
	cmpq	%rbp, %rsi
	je	.L419
	cmpl	32(%rsi), %edx
	jl	.L419
	testl	%r13d, %r13d
	js	.L419
	movl	36(%rsi), %eax
	leal	(%rax,%rax,2), %esi
	movslq	%ecx, %rax
	imulq	$715827883, %rax, %rax
	sarq	$35, %rax
	movl	%ecx, %edx
	sarl	$31, %edx
	subl	%edx, %eax
	leal	(%rax,%rax,2), %eax
	sall	$4, %eax
	movl	%ecx, %edx
	subl	%eax, %edx
	leal	7(%rdx), %eax
	cmovns	%edx, %eax
	sarl	$3, %eax
	leal	(%rax,%rsi,2), %eax
	movl	%eax, 60(%rsp)
	cmpl	16(%r15), %eax
	jge	.L419
	movl	%ecx, %eax
	sarl	$31, %eax
	shrl	$29, %eax
	addl	%eax, %ecx
	andl	$7, %ecx
	subl	%eax, %ecx
	movl	%ecx, 156(%rsp)
	leaq	156(%rsp), %rdx
	leaq	60(%rsp), %rsi
	leaq	64(%rsp), %rdi
.LEHB10:
	call	_ZNSt6vectorISt4pairIiiESaIS1_EE12emplace_backIJRKiiEEERS1_DpOT_@PLT
.LEHE10:
	addq	$1, %rbx
	movq	8(%r12), %rcx
	movq	(%r12), %rdx
	movq	%rcx, %rax
	subq	%rdx, %rax
	sarq	$2, %rax
	cmpq	%rax, %rbx
	jnb	.L456
.L423:
	leal	0(%r13,%rbx), %ecx
	movslq	%ecx, %rdx
	imulq	$715827883, %rdx, %rdx
	sarq	$35, %rdx
	movl	%ecx, %eax
	sarl	$31, %eax
	subl	%eax, %edx
	movq	112(%rsp), %rax
	testq	%rax, %rax
	je	.L419
	movq	%rbp, %rsi
	jmp	.L422
.L419:
	movl	$0, %ebx
.L425:
	movq	64(%rsp), %rdi
	testq	%rdi, %rdi
	je	.L418
.L432:
	movq	80(%rsp), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L418:
	leaq	96(%rsp), %rdi
	movq	112(%rsp), %rsi
	call	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E@PLT
	movl	%ebx, %eax
	addq	$168, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L456:
	.cfi_restore_state
	cmpq	%rdx, %rcx
	je	.L437
	movq	64(%rsp), %rdi
	movl	$0, %esi
	movl	$1, %r8d
	jmp	.L427
.L458:
	movl	4(%rdi,%rsi,8), %ecx
	movq	(%r15), %r9
	cltq
	addq	8(%r15), %rax
	addq	(%r9), %rax
	movl	(%rdx,%rsi,4), %r9d
	andl	$1, %r9d
	sall	%cl, %r9d
	movl	%r8d, %edx
	sall	%cl, %edx
	notl	%edx
	andb	(%rax), %dl
	orl	%r9d, %edx
	movb	%dl, (%rax)
.L426:
	addq	$1, %rsi
	movq	(%r12), %rdx
	movq	8(%r12), %rax
	subq	%rdx, %rax
	sarq	$2, %rax
	cmpq	%rax, %rsi
	jnb	.L457
.L427:
	movl	(%rdi,%rsi,8), %eax
	testl	%eax, %eax
	js	.L426
	cmpl	16(%r15), %eax
	jl	.L458
	jmp	.L426
.L437:
	movl	$1, %ebx
	jmp	.L425
.L436:
	movl	$1, %ebx
	jmp	.L418
.L439:
	movq	%rax, %rbx
	movq	64(%rsp), %rdi
	movq	80(%rsp), %rsi
	subq	%rdi, %rsi
	testq	%rdi, %rdi
	je	.L431
	call	_ZdlPvm@PLT
.L431:
	leaq	96(%rsp), %rdi
	movq	112(%rsp), %rsi
	call	_ZNSt8_Rb_treeIiSt4pairIKiiESt10_Select1stIS2_ESt4lessIiESaIS2_EE8_M_eraseEPSt13_Rb_tree_nodeIS2_E@PLT
	movq	%rbx, %rdi
.LEHB11:
	call	_Unwind_Resume@PLT
.LEHE11:
.L438:
	movq	%rax, %rbx
	jmp	.L431
.L457:
	movq	64(%rsp), %rdi
	movl	$1, %ebx
	jmp	.L432
	.cfi_endproc
.LFE3681:
	.section	.gcc_except_table
.LLSDA3681:
	.byte	0xff
	.byte	0xff
	.byte	0x1
	.uleb128 .LLSDACSE3681-.LLSDACSB3681
.LLSDACSB3681:
	.uleb128 .LEHB9-.LFB3681
	.uleb128 .LEHE9-.LEHB9
	.uleb128 .L438-.LFB3681
	.uleb128 0
	.uleb128 .LEHB10-.LFB3681
	.uleb128 .LEHE10-.LEHB10
	.uleb128 .L439-.LFB3681
	.uleb128 0
	.uleb128 .LEHB11-.LFB3681
	.uleb128 .LEHE11-.LEHB11
	.uleb128 0
	.uleb128 0
.LLSDACSE3681:
	.text
	.size	_ZN2tb12_GLOBAL__N_115write_substreamERK9SchConfigRK12SchSlotTraceRNS0_6StreamEiiRKSt6vectorIiSaIiEE, .-_ZN2tb12_GLOBAL__N_115write_substreamERK9SchConfigRK12SchSlotTraceRNS0_6StreamEiiRKSt6vectorIiSaIiEE
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC4:
	.string	"none"
	.section	.rodata.str1.8
	.align 8
.LC5:
	.string	"wide levels need 10-bit samples, the working format has %d"
	.section	.rodata.str1.1
.LC6:
	.string	"slice "
.LC7:
	.string	"basic_string::append"
.LC8:
	.string	" block "
.LC9:
	.string	" component "
.LC10:
	.string	" 