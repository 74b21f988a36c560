	.file	"sch_tb_score.cpp"
	.text
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC0:
	.string	"unknown"
	.text
	.type	_ZN2tb12_GLOBAL__N_19mode_nameEi, @function
_ZN2tb12_GLOBAL__N_19mode_nameEi:
.LFB3681:
	.cfi_startproc
	leaq	.LC0(%rip), %rax
	cmpl	$4, %edi
	ja	.L1
	movslq	%edi, %rdi
	leaq	_ZZN2tb12_GLOBAL__N_19mode_nameEiE5names(%rip), %rax
	movq	(%rax,%rdi,8), %rax
.L1:
	ret
	.cfi_endproc
.LFE3681:
	.size	_ZN2tb12_GLOBAL__N_19mode_nameEi, .-_ZN2tb12_GLOBAL__N_19mode_nameEi
	.type	_ZN2tb12_GLOBAL__N_110group_bitsEm, @function
_ZN2tb12_GLOBAL__N_110group_bitsEm:
.LFB3750:
	.cfi_startproc
	movq	8+_ZN2tb12_GLOBAL__N_110candidatesE(%rip), %rax
	movq	_ZN2tb12_GLOBAL__N_110candidatesE(%rip), %r8
	movq	%rax, %rdx
	subq	%r8, %rdx
	sarq	$4, %rdx
	cmpq	%r8, %rax
	je	.L8
	movl	$0, %eax
	movl	$0, %esi
	movl	$1, %r9d
	jmp	.L7
.L6:
	addq	$1, %rax
	cmpq	%rdx, %rax
	jnb	.L4
.L7:
	btq	%rax, %rdi
	jnc	.L6
	movq	%rax, %rcx
	salq	$4, %rcx
	movq	(%r8,%rcx), %rcx
	movl	4(%rcx), %ecx
	movq	%r9, %r10
	salq	%cl, %r10
	orq	%r10, %rsi
	jmp	.L6
.L8:
	movl	$0, %esi
.L4:
	movq	%rsi, %rax
	ret
	.cfi_endproc
.LFE3750:
	.size	_ZN2tb12_GLOBAL__N_110group_bitsEm, .-_ZN2tb12_GLOBAL__N_110group_bitsEm
	.type	_ZN2tb12_GLOBAL__N_110rect_equalERKNS_5ImageERKNS_12DecodeExpectEiiii, @function
_ZN2tb12_GLOBAL__N_110rect_equalERKNS_5ImageERKNS_12DecodeExpectEiiii:
.LFB3769:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	leal	(%rcx,%r9), %ebp
	testl	%r9d, %r9d
	jle	.L16
	movq	%rdi, %r10
	movq	%rsi, %r11
	movl	%edx, %ebx
	movslq	%ecx, %rax
	movq	%rax, %r9
	leal	(%rdx,%r8), %edi
	subl	%eax, %ecx
.L12:
	testl	%r8d, %r8d
	jle	.L15
	movslq	%ebx, %rax
	movslq	(%r10), %rdx
	imulq	%r9, %rdx
	movq	16(%r10), %rsi
	leaq	(%rsi,%rdx,4), %rsi
	movslq	8(%r11), %rdx
	imulq	%r9, %rdx
	movq	200(%r11), %r14
	leaq	(%r14,%rdx,4), %rdx
.L13:
	movl	(%rsi,%rax,4), %r14d
	cmpl	%r14d, (%rdx,%rax,4)
	jne	.L17
	addq	$1, %rax
	cmpl	%eax, %edi
	jg	.L13
.L15:
	addq	$1, %r9
	leal	(%rcx,%r9), %eax
	cmpl	%ebp, %eax
	jl	.L12
	movl	$1, %eax
	jmp	.L10
.L16:
	movl	$1, %eax
	jmp	.L10
.L17:
	movl	$0, %eax
.L10:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE3769:
	.size	_ZN2tb12_GLOBAL__N_110rect_equalERKNS_5ImageERKNS_12DecodeExpectEiiii, .-_ZN2tb12_GLOBAL__N_110rect_equalERKNS_5ImageERKNS_12DecodeExpectEiiii
	.type	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ14tb_mem_corruptEUlRKS2_SB_E_EEEvT_T0_, @function
_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ14tb_mem_corruptEUlRKS2_SB_E_EEEvT_T0_:
.LFB5612:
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
	jge	.L22
.L23:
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
	jg	.L23
.L22:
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
.LFE5612:
	.size	_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ14tb_mem_corruptEUlRKS2_SB_E_EEEvT_T0_, .-_ZSt25__unguarded_linear_insertIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEENS0_5__ops14_Val_comp_iterIZ14tb_mem_corruptEUlRKS2_SB_E_EEEvT_T0_
	.type	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ14tb_mem_corruptEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_, @function
_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ14tb_mem_corruptEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_:
.LFB5823:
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
	jge	.L27
	movq	%rsi, %rcx
	jmp	.L29
.L35:
	movq	%rax, %rcx
.L29:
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
	jl	.L35
	testb	$1, %r10b
	jne	.L30
.L33:
	subq	$2, %r10
	movq	%r10, %rdx
	shrq	$63, %rdx
	addq	%r10, %rdx
	sarq	%rdx
	cmpq	%rax, %rdx
	je	.L41
.L30:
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
	jg	.L32
	jmp	.L31
.L37:
	movq	%rsi, %rax
	jmp	.L33
.L41:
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
	jmp	.L30
.L36:
	movq	%rdx, %rcx
.L32:
	leaq	(%rcx,%rcx,8), %rdx
	leaq	(%rcx,%rdx,4), %rdx
	leaq	(%rdi,%rdx,4), %rdx
	cmpl	4(%rdx), %r8d
	jle	.L31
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
	jl	.L36
.L31:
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
.L27:
	.cfi_restore_state
	testb	$1, %dl
	je	.L37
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
	jmp	.L31
	.cfi_endproc
.LFE5823:
	.size	_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ14tb_mem_corruptEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_, .-_ZSt13__adjust_heapIN9__gnu_cxx17__normal_iteratorIP9BlockInfoSt6vectorIS2_SaIS2_EEEElS2_NS0_5__ops15_Iter_comp_iterIZ14tb_mem_corruptEUlRKS2_SB_E_EEEvT_T0_SF_T1_T2_
	.section	.text._ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev,"axG",@progbits,_ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED5Ev,comdat
	.align 2
	.weak	_ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev
	.type	_ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev, @function
_ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev:
.LFB5990:
	.cfi_startproc
	ret
	.cfi_endproc
.LFE5990:
	.size	_ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev, .-_ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev
	.weak	_ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED1Ev
	.set	_ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED1Ev,_ZNSt23_Sp_counted_ptr_inplaceIN2tb12DecodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev
	.section	.text._ZNSt23_Sp_counted_ptr_inplaceIN2tb12EncodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev,"axG",@progbits,_ZNSt23_Sp_counted_ptr_inplaceIN2tb12EncodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED5Ev,comdat
	.align 2
	.weak	_ZNSt23_Sp_counted_ptr_inplaceIN2tb12EncodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev
	.type	_ZNSt23_Sp_counted_ptr_inplaceIN2tb12EncodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev, @function
_ZNSt23_Sp_counted_ptr_inplaceIN2tb12EncodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev:
.LFB5997:
	.cfi_startproc
	ret
	.cfi_endproc
.LFE5997:
	.size	_ZNSt23_Sp_counted_ptr_inplaceIN2tb12EncodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev, .-_ZNSt23_Sp_counted_ptr_inplaceIN2tb12EncodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED2Ev
	.weak	_ZNSt23_Sp_counted_ptr_inplaceIN2tb12EncodeExpectESaIvELN9__gnu_cxx12_Lock_policyE2EED1Ev
	.set	_ZNSt23_Sp_counted_ptr_inplace